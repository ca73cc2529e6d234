+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_reg_slice.v
rtl/common/amv_sync_fifo.v
rtl/render/amv_window_queue.v
rtl/render/amv_window_port.v
rtl/render/amv_window_adder.v
rtl/render/amv_window_sum.v
rtl/render/amv_window_sums.v
rtl/render/amv_window_bank.v
rtl/render/amv_window.v
dv/checkers/amv_window_bank_checker.sv
dv/checkers/amv_window_bank_bind.sv
dv/checkers/amv_window_queue_checker.sv
dv/checkers/amv_window_queue_bind.sv
dv/checkers/amv_window_port_checker.sv
dv/checkers/amv_window_port_bind.sv
dv/checkers/amv_window_checker.sv
dv/checkers/amv_window_bind.sv
dv/unit/window/tb_window.sv
