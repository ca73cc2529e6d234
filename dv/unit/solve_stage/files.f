+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_reg_slice.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_sync_2ff.v
rtl/common/amv_reset_sync.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_shift_pipe.v
rtl/solver/amv_fp_prod_pack.v
rtl/solver/amv_fp_mul.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_fp_from_fixed.v
rtl/solver/amv_fp_to_fixed.v
rtl/solver/amv_fp_recip_seed.v
rtl/solver/amv_fp_recip.v
rtl/solver/amv_pcs_add.v
rtl/solver/amv_pcs_lane.v
rtl/solver/amv_pcs_dot.v
rtl/solver/amv_ldlt_lanes.v
rtl/solver/amv_ldlt_record.v
rtl/solver/amv_ldlt_engine.v
rtl/solver/amv_back_sub.v
rtl/solver/amv_solver_ly_write.v
rtl/solver/amv_solver_ly_read.v
rtl/solver/amv_solver_warp_write.v
rtl/solver/amv_solver_mem.v
rtl/assembly/amv_asm_compare.v
rtl/assembly/amv_asm_mac.v
rtl/assembly/amv_asm_core.v
rtl/assembly/amv_asm_feed_fetch.v
rtl/assembly/amv_asm_feed_stream.v
rtl/assembly/amv_asm_feed_words.v
rtl/assembly/amv_asm_feeder.v
rtl/assembly/amv_map_store.v
rtl/solver/amv_solve_stage.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_asm_core_checker.sv
dv/checkers/amv_asm_core_bind.sv
dv/checkers/amv_asm_feeder_checker.sv
dv/checkers/amv_asm_feeder_bind.sv
dv/checkers/amv_map_store_checker.sv
dv/checkers/amv_map_store_bind.sv
dv/checkers/amv_ldlt_engine_checker.sv
dv/checkers/amv_ldlt_engine_bind.sv
dv/checkers/amv_back_sub_checker.sv
dv/checkers/amv_back_sub_bind.sv
dv/checkers/amv_solver_mem_checker.sv
dv/checkers/amv_solver_mem_bind.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_solve_stage_checker.sv
dv/checkers/amv_solve_stage_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_unit_memory.sv
dv/unit/solve_stage/tb_solve_stage.sv
