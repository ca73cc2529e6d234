dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_axi_checker.sv
dv/checkers/amv_analysis_stage_checker.sv
dv/checkers/amv_analysis_stage_bind.sv
dv/checkers/amv_asm_core_checker.sv
dv/checkers/amv_asm_core_bind.sv
dv/checkers/amv_asm_feeder_checker.sv
dv/checkers/amv_asm_feeder_bind.sv
dv/checkers/amv_axi_guard_checker.sv
dv/checkers/amv_axi_guard_bind.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_back_sub_checker.sv
dv/checkers/amv_back_sub_bind.sv
dv/checkers/amv_binner_checker.sv
dv/checkers/amv_binner_bind.sv
dv/checkers/amv_box_filter_checker.sv
dv/checkers/amv_box_filter_bind.sv
dv/checkers/amv_ewa_unit_checker.sv
dv/checkers/amv_ewa_unit_bind.sv
dv/checkers/amv_features_checker.sv
dv/checkers/amv_features_bind.sv
dv/checkers/amv_fft_checker.sv
dv/checkers/amv_fft_bind.sv
dv/checkers/amv_frame_fetch_checker.sv
dv/checkers/amv_frame_fetch_bind.sv
dv/checkers/amv_frame_sched_checker.sv
dv/checkers/amv_frame_sched_bind.sv
dv/checkers/amv_frame_writer_checker.sv
dv/checkers/amv_frame_writer_bind.sv
dv/checkers/amv_grid_sample_checker.sv
dv/checkers/amv_grid_sample_bind.sv
dv/checkers/amv_l1_cache_checker.sv
dv/checkers/amv_l1_cache_bind.sv
dv/checkers/amv_ldlt_engine_checker.sv
dv/checkers/amv_ldlt_engine_bind.sv
dv/checkers/amv_line_buffer_checker.sv
dv/checkers/amv_line_buffer_bind.sv
dv/checkers/amv_map_store_checker.sv
dv/checkers/amv_map_store_bind.sv
dv/checkers/amv_matcher_checker.sv
dv/checkers/amv_matcher_bind.sv
dv/checkers/amv_qft_stripe_checker.sv
dv/checkers/amv_qft_stripe_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_regs_checker.sv
dv/checkers/amv_regs_bind.sv
dv/checkers/amv_reset_sync_checker.sv
dv/checkers/amv_reset_sync_bind.sv
dv/checkers/amv_render_stage_checker.sv
dv/checkers/amv_render_stage_bind.sv
dv/checkers/amv_saliency_checker.sv
dv/checkers/amv_saliency_bind.sv
dv/checkers/amv_scaler_checker.sv
dv/checkers/amv_scaler_bind.sv
dv/checkers/amv_scene_cut_checker.sv
dv/checkers/amv_scene_cut_bind.sv
dv/checkers/amv_sobel_checker.sv
dv/checkers/amv_sobel_bind.sv
dv/checkers/amv_solve_stage_checker.sv
dv/checkers/amv_solve_stage_bind.sv
dv/checkers/amv_solver_mem_checker.sv
dv/checkers/amv_solver_mem_bind.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_warp_fetch_checker.sv
dv/checkers/amv_warp_fetch_bind.sv
dv/checkers/amv_warp_interp_checker.sv
dv/checkers/amv_warp_interp_bind.sv
dv/checkers/amv_watchdog_checker.sv
dv/checkers/amv_watchdog_bind.sv
// The window bank checker keeps a copy of every RAM word of the 32 banks and about doubled
// the time of a top-level test, so it is bound only where the window is tested alone or in
// its render stage: the unit tests window, render_stage and render_stage_inline. The
// top-level tests keep the checkers of the window, its port and its queue.
dv/checkers/amv_window_queue_checker.sv
dv/checkers/amv_window_queue_bind.sv
dv/checkers/amv_window_port_checker.sv
dv/checkers/amv_window_port_bind.sv
dv/checkers/amv_window_checker.sv
dv/checkers/amv_window_bind.sv
