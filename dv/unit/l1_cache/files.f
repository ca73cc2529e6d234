+incdir+rtl/include
rtl/common/amv_reg_slice.v
rtl/render/amv_l1_cache.v
dv/checkers/amv_l1_cache_checker.sv
dv/checkers/amv_l1_cache_bind.sv
dv/unit/l1_cache/tb_l1_cache.sv
