[tasks]
unique
model

[options]
mode bmc
unique: depth 12
model: depth 10

[engines]
abc bmc3

[script]
unique: read_slang -D UNIQUE -I . amv_l1_cache.v amv_reg_slice.v amv_l1_cache_formal.sv --top amv_l1_cache_formal
model: read_slang -I . amv_l1_cache.v amv_reg_slice.v amv_l1_cache_formal.sv --top amv_l1_cache_formal
prep -top amv_l1_cache_formal

[files]
amv_formal_reset.svh dv/formal/amv_formal_reset.svh
amv_sizes.vh rtl/include/amv_sizes.vh
amv_if.vh rtl/include/amv_if.vh
amv_render.vh rtl/include/amv_render.vh
amv_l1_cache.v rtl/render/amv_l1_cache.v
amv_reg_slice.v rtl/common/amv_reg_slice.v
amv_l1_cache_formal.sv dv/formal/amv_l1_cache_formal.sv
