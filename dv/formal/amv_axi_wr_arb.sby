[tasks]
safety
order
answer
progress

[options]
mode prove
order: depth 4
answer: depth 4
progress: depth 4

[engines]
safety: abc pdr
progress: smtbmc yices
order: smtbmc yices
answer: smtbmc yices

[script]
safety: read_slang -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
order: read_slang -D ORDER -D INVARIANTS -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
answer: read_slang -D ANSWER -D INVARIANTS -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
progress: read_slang -D PROGRESS -D INVARIANTS -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
prep -top amv_axi_wr_arb_formal

[files]
amv_formal_reset.svh dv/formal/amv_formal_reset.svh
amv_axi.vh rtl/include/amv_axi.vh
amv_axi_wr_arb.v rtl/axi/amv_axi_wr_arb.v
amv_sync_fifo.v dv/formal/amv_sync_fifo_model.sv
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_axi_wr_arb_formal.sv dv/formal/amv_axi_wr_arb_formal.sv
