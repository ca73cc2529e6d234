+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_ram_1rw.v
rtl/common/amv_ram_tree.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_reg_slice.v
rtl/common/amv_sync_2ff.v
rtl/common/amv_reset_sync.v
rtl/input/amv_frame_fetch.v
rtl/input/amv_unpack.v
rtl/input/amv_scaler_hpass.v
rtl/input/amv_scaler_vpass.v
rtl/input/amv_scaler.v
rtl/features/amv_feat_mul.v
rtl/features/amv_corner.v
rtl/features/amv_nms.v
rtl/features/amv_wh_desc.v
rtl/features/amv_tile_cap.v
rtl/features/amv_features.v
rtl/features/amv_matcher.v
rtl/features/amv_binner.v
rtl/saliency/amv_scene_cut.v
rtl/saliency/amv_fft_twiddle.v
rtl/saliency/amv_fft_delay.v
rtl/saliency/amv_fft_mul.v
rtl/saliency/amv_fft_stage.v
rtl/saliency/amv_fft.v
rtl/saliency/amv_sal_mul.v
rtl/saliency/amv_phase_seed.v
rtl/saliency/amv_phase_norm.v
rtl/saliency/amv_sobel.v
rtl/saliency/amv_box_filter.v
rtl/saliency/amv_grid_sample.v
rtl/saliency/amv_qft_stripe.v
rtl/saliency/amv_saliency.v
rtl/input/amv_stream_in.v
rtl/input/amv_analysis_stage.v
rtl/axi/amv_axi_wr_arb.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_frame_fetch_checker.sv
dv/checkers/amv_frame_fetch_bind.sv
dv/checkers/amv_scaler_checker.sv
dv/checkers/amv_scaler_bind.sv
dv/checkers/amv_features_checker.sv
dv/checkers/amv_features_bind.sv
dv/checkers/amv_matcher_checker.sv
dv/checkers/amv_matcher_bind.sv
dv/checkers/amv_binner_checker.sv
dv/checkers/amv_binner_bind.sv
dv/checkers/amv_scene_cut_checker.sv
dv/checkers/amv_scene_cut_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_fft_checker.sv
dv/checkers/amv_fft_bind.sv
dv/checkers/amv_sobel_checker.sv
dv/checkers/amv_sobel_bind.sv
dv/checkers/amv_box_filter_checker.sv
dv/checkers/amv_box_filter_bind.sv
dv/checkers/amv_grid_sample_checker.sv
dv/checkers/amv_grid_sample_bind.sv
dv/checkers/amv_qft_stripe_checker.sv
dv/checkers/amv_qft_stripe_bind.sv
dv/checkers/amv_saliency_checker.sv
dv/checkers/amv_saliency_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_analysis_stage_checker.sv
dv/checkers/amv_analysis_stage_bind.sv
dv/checkers/amv_stream_in_checker.sv
dv/checkers/amv_stream_in_bind.sv
dv/bfm/amv_axi_dram.sv
dv/unit/analysis_stage/tb_analysis_stage.sv
