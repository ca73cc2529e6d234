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
rtl/saliency/amv_scene_cut.v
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
