[tasks]
ownership bitlevel
records
sums
order bitlevel

[options]
bitlevel: mode bmc
ownership: depth 20
order: depth 20
~bitlevel: mode prove
records: depth 2
sums: depth 12

[engines]
bitlevel: abc bmc3
records: smtbmc bitwuzla
sums: smtbmc bitwuzla

[script]
ownership: read_slang -D OWNERSHIP -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_tree.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
records: read_slang -D RECORDS -D QUEUES -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_tree.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
sums: read_slang -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_tree.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
order: read_slang -D ORDER -I . amv_window.v amv_window_port.v amv_window_queue.v amv_window_adder.v amv_window_sum.v amv_window_sums.v amv_window_bank.v amv_reg_slice.v amv_sync_fifo.v amv_ram_tree.v amv_ram_1r1w.v amv_window_formal.sv --top amv_window_formal
prep -top amv_window_formal
setundef -undriven -anyseq
bitlevel: opt -full
bitlevel: techmap
bitlevel: opt -fast
bitlevel: setundef -anyseq

[files]
amv_sizes.vh rtl/include/amv_sizes.vh
amv_if.vh rtl/include/amv_if.vh
amv_render.vh rtl/include/amv_render.vh
amv_row_slot.vh rtl/include/amv_row_slot.vh
amv_window.v rtl/render/amv_window.v
amv_window_port.v rtl/render/amv_window_port.v
amv_window_queue.v rtl/render/amv_window_queue.v
amv_window_adder.v rtl/render/amv_window_adder.v
amv_window_sum.v rtl/render/amv_window_sum.v
amv_window_sums.v rtl/render/amv_window_sums.v
amv_window_bank.v rtl/render/amv_window_bank.v
amv_reg_slice.v rtl/common/amv_reg_slice.v
amv_sync_fifo.v dv/formal/amv_sync_fifo_model.sv
amv_ram_tree.v rtl/common/amv_ram_tree.v
amv_ram_1r1w.v dv/formal/amv_ram_1r1w_free.sv
amv_window_formal.sv dv/formal/amv_window_formal.sv

