+incdir+rtl/include
rtl/render/amv_exp_table.v
rtl/render/amv_interp_table.v
rtl/render/amv_render_delay.v
rtl/render/amv_render_interp.v
rtl/render/amv_ewa_mul.v
rtl/render/amv_ewa_lattice.v
rtl/render/amv_ewa_setup.v
rtl/render/amv_ewa_lane.v
rtl/render/amv_ewa_raster.v
rtl/render/amv_ewa_unit.v
dv/checkers/amv_ewa_unit_checker.sv
dv/checkers/amv_ewa_unit_bind.sv
dv/unit/ewa_unit/tb_ewa_unit.sv
