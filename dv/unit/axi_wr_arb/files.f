+incdir+rtl/include
+incdir+dv/bfm
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/axi/amv_axi_wr_arb.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/bfm/amv_axi_dram.sv
dv/unit/axi_wr_arb/tb_axi_wr_arb.sv
