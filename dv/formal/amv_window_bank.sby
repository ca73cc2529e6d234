[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D INVARIANTS -I . amv_window_bank.v amv_ram_tree.v amv_ram_1r1w.v amv_window_bank_formal.sv --top amv_window_bank_formal
reach: read_slang -D COVERS -I . amv_window_bank.v amv_ram_tree.v amv_ram_1r1w.v amv_window_bank_formal.sv --top amv_window_bank_formal
prep -top amv_window_bank_formal

[files]
amv_if.vh rtl/include/amv_if.vh
amv_window_bank.v rtl/render/amv_window_bank.v
amv_ram_tree.v rtl/common/amv_ram_tree.v
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_window_bank_formal.sv dv/formal/amv_window_bank_formal.sv
