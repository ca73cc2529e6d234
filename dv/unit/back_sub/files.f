+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_pcs_dot.v
rtl/solver/amv_fp_to_fixed.v
rtl/solver/amv_back_sub.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_back_sub_checker.sv
dv/checkers/amv_back_sub_bind.sv
dv/unit/back_sub/tb_back_sub.sv
