+incdir+rtl/include
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_mul.v
dv/unit/fp_mul/tb_fp_mul.sv
