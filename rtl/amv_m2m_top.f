+incdir+rtl/include
rtl/assembly/amv_asm_compare.v
rtl/assembly/amv_asm_core.v
rtl/assembly/amv_asm_feed_fetch.v
rtl/assembly/amv_asm_feed_stream.v
rtl/assembly/amv_asm_feed_words.v
rtl/assembly/amv_asm_feeder.v
rtl/assembly/amv_asm_mac.v
rtl/assembly/amv_map_store.v
rtl/axi/amv_axi_guard.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_ram_1rw.v
rtl/common/amv_reg_slice.v
rtl/common/amv_reset_sync.v
rtl/common/amv_sync_2ff.v
rtl/common/amv_sync_fifo.v
rtl/control/amv_config_check.v
rtl/control/amv_frame_sched.v
rtl/control/amv_regs.v
rtl/control/amv_watchdog.v
rtl/features/amv_binner.v
rtl/features/amv_corner.v
rtl/features/amv_feat_mul.v
rtl/features/amv_features.v
rtl/features/amv_matcher.v
rtl/features/amv_nms.v
rtl/features/amv_tile_cap.v
rtl/features/amv_wh_desc.v
rtl/input/amv_analysis_stage.v
rtl/input/amv_frame_fetch.v
rtl/input/amv_scaler.v
rtl/input/amv_scaler_hpass.v
rtl/input/amv_scaler_vpass.v
rtl/input/amv_unpack.v
rtl/render/amv_ewa_lane.v
rtl/render/amv_ewa_lattice.v
rtl/render/amv_ewa_mul.v
rtl/render/amv_ewa_raster.v
rtl/render/amv_ewa_setup.v
rtl/render/amv_ewa_unit.v
rtl/render/amv_exp_table.v
rtl/render/amv_frame_writer.v
rtl/render/amv_interp_table.v
rtl/render/amv_l1_cache.v
rtl/render/amv_line_buffer.v
rtl/render/amv_normalize.v
rtl/render/amv_render_delay.v
rtl/render/amv_render_interp.v
rtl/render/amv_render_stage.v
rtl/render/amv_warp_axis.v
rtl/render/amv_warp_fetch.v
rtl/render/amv_warp_interp.v
rtl/render/amv_warp_view.v
rtl/render/amv_window_queue.v
rtl/render/amv_window_port.v
rtl/render/amv_window_adder.v
rtl/render/amv_window_sum.v
rtl/render/amv_window_sums.v
rtl/render/amv_window.v
rtl/render/amv_window_bank.v
rtl/saliency/amv_box_filter.v
rtl/saliency/amv_fft.v
rtl/saliency/amv_fft_delay.v
rtl/saliency/amv_fft_mul.v
rtl/saliency/amv_fft_stage.v
rtl/saliency/amv_fft_twiddle.v
rtl/saliency/amv_grid_sample.v
rtl/saliency/amv_phase_norm.v
rtl/saliency/amv_phase_seed.v
rtl/saliency/amv_qft_stripe.v
rtl/saliency/amv_sal_mul.v
rtl/saliency/amv_saliency.v
rtl/saliency/amv_scene_cut.v
rtl/saliency/amv_sobel.v
rtl/solver/amv_back_sub.v
rtl/solver/amv_fp_from_fixed.v
rtl/solver/amv_fp_mul.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_recip.v
rtl/solver/amv_fp_recip_seed.v
rtl/solver/amv_fp_to_fixed.v
rtl/solver/amv_ldlt_engine.v
rtl/solver/amv_ldlt_lanes.v
rtl/solver/amv_ldlt_record.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_pcs_dot.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_shift_pipe.v
rtl/solver/amv_solve_stage.v
rtl/solver/amv_solver_ly_read.v
rtl/solver/amv_solver_ly_write.v
rtl/solver/amv_solver_mem.v
rtl/solver/amv_solver_warp_write.v
rtl/top/amv_core.v
rtl/top/amv_m2m_top.v
