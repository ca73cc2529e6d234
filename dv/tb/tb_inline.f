-f rtl/amv_inline_top.f
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_regs_checker.sv
dv/checkers/amv_regs_bind.sv
dv/checkers/amv_frame_sched_checker.sv
dv/checkers/amv_frame_sched_bind.sv
dv/checkers/amv_watchdog_checker.sv
dv/checkers/amv_watchdog_bind.sv
dv/checkers/amv_axi_rules.sv
dv/checkers/amv_axi_checker.sv
dv/checkers/amv_axi_rd_arb_checker.sv
dv/checkers/amv_axi_rd_arb_bind.sv
dv/checkers/amv_axi_wr_arb_checker.sv
dv/checkers/amv_axi_wr_arb_bind.sv
dv/checkers/amv_axi_guard_checker.sv
dv/checkers/amv_axi_guard_bind.sv
dv/bfm/amv_apb_master.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_axis_source.sv
dv/bfm/amv_axis_sink.sv
dv/checkers/amv_async_fifo_checker.sv
dv/checkers/amv_async_fifo_bind.sv
dv/checkers/amv_stream_in_checker.sv
dv/checkers/amv_stream_in_bind.sv
dv/checkers/amv_panel_out_checker.sv
dv/checkers/amv_panel_out_bind.sv
dv/tb/tb_inline.sv
