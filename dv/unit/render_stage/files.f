+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_ram_1rw.v
rtl/common/amv_reg_slice.v
rtl/common/amv_sync_fifo.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
rtl/input/amv_frame_fetch.v
rtl/render/amv_render_delay.v
rtl/render/amv_ewa_mul.v
rtl/render/amv_warp_fetch.v
rtl/render/amv_warp_axis.v
rtl/render/amv_warp_view.v
rtl/render/amv_warp_interp.v
rtl/render/amv_exp_table.v
rtl/render/amv_interp_table.v
rtl/render/amv_render_interp.v
rtl/render/amv_ewa_lattice.v
rtl/render/amv_ewa_setup.v
rtl/render/amv_ewa_lane.v
rtl/render/amv_ewa_raster.v
rtl/render/amv_ewa_unit.v
rtl/render/amv_l1_cache.v
rtl/render/amv_line_buffer.v
rtl/render/amv_window_bank.v
rtl/render/amv_window_queue.v
rtl/render/amv_window_port.v
rtl/render/amv_window_adder.v
rtl/render/amv_window_sum.v
rtl/render/amv_window_sums.v
rtl/render/amv_window.v
rtl/render/amv_normalize.v
rtl/render/amv_frame_writer.v
rtl/render/amv_render_stage.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_frame_fetch_checker.sv
dv/checkers/amv_frame_fetch_bind.sv
dv/checkers/amv_warp_fetch_checker.sv
dv/checkers/amv_warp_fetch_bind.sv
dv/checkers/amv_warp_interp_checker.sv
dv/checkers/amv_warp_interp_bind.sv
dv/checkers/amv_ewa_unit_checker.sv
dv/checkers/amv_ewa_unit_bind.sv
dv/checkers/amv_l1_cache_checker.sv
dv/checkers/amv_l1_cache_bind.sv
dv/checkers/amv_frame_writer_checker.sv
dv/checkers/amv_frame_writer_bind.sv
dv/checkers/amv_render_stage_checker.sv
dv/checkers/amv_render_stage_bind.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_unit_memory.sv
dv/unit/render_stage/tb_render_stage.sv
