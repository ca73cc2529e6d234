+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/render/amv_render_delay.v
rtl/render/amv_ewa_mul.v
rtl/render/amv_warp_fetch.v
rtl/render/amv_warp_axis.v
rtl/render/amv_warp_view.v
rtl/render/amv_warp_interp.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_warp_fetch_checker.sv
dv/checkers/amv_warp_fetch_bind.sv
dv/checkers/amv_warp_interp_checker.sv
dv/checkers/amv_warp_interp_bind.sv
dv/bfm/amv_axi_dram.sv
dv/unit/warp_interp/tb_warp_interp.sv
