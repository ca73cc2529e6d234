+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_2ff.v
rtl/common/amv_reset_sync.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_reg_slice.v
rtl/axi/amv_axi_guard.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_axi_checker.sv
dv/checkers/amv_axi_guard_checker.sv
dv/checkers/amv_axi_guard_bind.sv
dv/checkers/amv_edge_checker.sv
dv/checkers/amv_axi_guard_edge_bind.sv
dv/bfm/amv_axi_dram.sv
dv/unit/axi_guard/tb_axi_guard.sv
