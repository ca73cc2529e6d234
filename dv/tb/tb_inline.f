-f rtl/amv_inline_top.f
-f dv/checkers/amv_checkers.f
dv/checkers/amv_async_fifo_checker.sv
dv/checkers/amv_async_fifo_bind.sv
dv/checkers/amv_panel_out_checker.sv
dv/checkers/amv_panel_out_bind.sv
dv/checkers/amv_stream_in_checker.sv
dv/checkers/amv_stream_in_bind.sv
dv/bfm/amv_apb_master.sv
dv/bfm/amv_axi_dram.sv
dv/bfm/amv_axis_source.sv
dv/bfm/amv_axis_sink.sv
dv/tb/tb_inline.sv
