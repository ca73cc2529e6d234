[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D INVARIANTS -I . amv_window_bank.v amv_ram_1r1w.v amv_window_bank_formal.sv --top amv_window_bank_formal
prep -top amv_window_bank_formal

[files]
amv_if.vh rtl/include/amv_if.vh
amv_window_bank.v rtl/render/amv_window_bank.v
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_window_bank_formal.sv dv/formal/amv_window_bank_formal.sv
