+incdir+rtl/include
rtl/common/amv_sync_2ff.v
rtl/common/amv_reset_sync.v
rtl/common/amv_async_fifo.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_async_fifo_checker.sv
dv/checkers/amv_async_fifo_bind.sv
dv/checkers/amv_reset_sync_checker.sv
dv/checkers/amv_reset_sync_bind.sv
dv/checkers/amv_edge_checker.sv
dv/checkers/amv_async_fifo_edge_bind.sv
dv/unit/async_fifo/tb_async_fifo.sv
