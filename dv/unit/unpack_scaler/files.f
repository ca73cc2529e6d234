+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_reg_slice.v
rtl/input/amv_unpack.v
rtl/input/amv_scaler_hpass.v
rtl/input/amv_scaler_vpass.v
rtl/input/amv_scaler.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_scaler_checker.sv
dv/checkers/amv_scaler_bind.sv
dv/unit/unpack_scaler/tb_unpack_scaler.sv
