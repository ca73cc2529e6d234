+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_reg_slice.v
rtl/input/amv_stream_in.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_reg_slice_bind.sv
dv/checkers/amv_stream_in_checker.sv
dv/checkers/amv_stream_in_bind.sv
dv/unit/stream_in/tb_stream_in.sv
