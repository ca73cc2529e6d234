+incdir+rtl/include
+incdir+dv/bfm
rtl/axi/amv_axi_rd_arb.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/bfm/amv_axi_dram.sv
dv/unit/axi_rd_arb/tb_axi_rd_arb.sv
