+incdir+rtl/include
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_fp_recip_seed.v
rtl/solver/amv_fp_recip.v
dv/unit/fp_recip/tb_fp_recip.sv
