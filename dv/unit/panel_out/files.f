+incdir+rtl/include
rtl/common/amv_sync_2ff.v
rtl/common/amv_reset_sync.v
rtl/common/amv_async_fifo.v
rtl/common/amv_reg_slice.v
rtl/render/amv_panel_out.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_async_fifo_checker.sv
dv/checkers/amv_async_fifo_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_panel_out_checker.sv
dv/checkers/amv_panel_out_bind.sv
dv/checkers/amv_edge_checker.sv
dv/checkers/amv_async_fifo_edge_bind.sv
dv/checkers/amv_panel_out_edge_bind.sv
dv/unit/panel_out/tb_panel_out.sv
