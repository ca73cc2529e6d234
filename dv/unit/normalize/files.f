+incdir+rtl/include
rtl/render/amv_interp_table.v
rtl/render/amv_render_delay.v
rtl/render/amv_render_interp.v
rtl/render/amv_normalize.v
dv/unit/normalize/tb_normalize.sv
