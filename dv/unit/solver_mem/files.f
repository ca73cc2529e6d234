+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
rtl/solver/amv_solver_ly_write.v
rtl/solver/amv_solver_ly_read.v
rtl/solver/amv_solver_warp_write.v
rtl/solver/amv_solver_mem.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_solver_mem_checker.sv
dv/checkers/amv_solver_mem_bind.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_unit_memory.sv
dv/unit/solver_mem/tb_solver_mem.sv
