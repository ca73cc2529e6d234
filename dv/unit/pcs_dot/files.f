+incdir+rtl/include
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_pcs_dot.v
dv/unit/pcs_dot/tb_pcs_dot.sv
