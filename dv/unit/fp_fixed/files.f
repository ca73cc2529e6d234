+incdir+rtl/include
rtl/solver/amv_fp_pack.v
rtl/solver/amv_fp_from_fixed.v
rtl/solver/amv_fp_to_fixed.v
dv/unit/fp_fixed/tb_fp_fixed.sv
