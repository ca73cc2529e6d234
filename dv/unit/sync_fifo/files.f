+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/unit/sync_fifo/tb_sync_fifo.sv
