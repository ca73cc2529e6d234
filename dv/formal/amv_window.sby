[tasks]
ownership
records
sums

[options]
ownership: mode bmc
ownership: depth 170
records: mode prove
records: depth 4
sums: mode prove
sums: depth 12

[engines]
ownership: abc bmc3
records: smtbmc yices
sums: smtbmc yices

[script]
ownership: read_slang -D OWNERSHIP -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
records: read_slang -D RECORDS -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
sums: read_slang -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
prep -top amv_window_formal

[files]
amv_sizes.vh rtl/include/amv_sizes.vh
amv_if.vh rtl/include/amv_if.vh
amv_render.vh rtl/include/amv_render.vh
amv_window.v rtl/render/amv_window.v
amv_window_port.v rtl/render/amv_window_port.v
amv_window_queue.v rtl/render/amv_window_queue.v
amv_window_adder.v rtl/render/amv_window_adder.v
amv_window_sum.v rtl/render/amv_window_sum.v
amv_window_sums.v rtl/render/amv_window_sums.v
amv_window_bank.v rtl/render/amv_window_bank.v
amv_reg_slice.v rtl/common/amv_reg_slice.v
amv_sync_fifo.v rtl/common/amv_sync_fifo.v
amv_ram_1r1w.v dv/formal/amv_ram_1r1w_free.sv
amv_window_formal.sv dv/formal/amv_window_formal.sv
