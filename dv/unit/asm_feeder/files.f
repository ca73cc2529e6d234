+incdir+rtl/include
+incdir+dv/bfm
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_reg_slice.v
rtl/common/amv_sync_fifo.v
rtl/solver/amv_mul_24x24.v
rtl/solver/amv_shift_pipe.v
rtl/solver/amv_fp_pack.v
rtl/solver/amv_fp_from_fixed.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
rtl/assembly/amv_asm_feed_fetch.v
rtl/assembly/amv_asm_feed_stream.v
rtl/assembly/amv_asm_feed_words.v
rtl/assembly/amv_asm_feeder.v
rtl/assembly/amv_map_store.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_asm_feeder_checker.sv
dv/checkers/amv_asm_feeder_bind.sv
dv/checkers/amv_map_store_checker.sv
dv/checkers/amv_map_store_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_unit_memory.sv
dv/unit/asm_feeder/tb_asm_feeder.sv
