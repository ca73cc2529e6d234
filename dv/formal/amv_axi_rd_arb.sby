[tasks]
safety
answer
progress

[options]
mode prove
~safety: depth 8

[engines]
safety: abc pdr
~safety: smtbmc yices

[script]
safety: read_slang -I . amv_axi_rd_arb.v amv_axi_rd_arb_formal.sv --top amv_axi_rd_arb_formal
answer: read_slang -D ANSWER -D INVARIANTS -I . amv_axi_rd_arb.v amv_axi_rd_arb_formal.sv --top amv_axi_rd_arb_formal
progress: read_slang -D PROGRESS -D INVARIANTS -I . amv_axi_rd_arb.v amv_axi_rd_arb_formal.sv --top amv_axi_rd_arb_formal
prep -top amv_axi_rd_arb_formal

[files]
amv_formal_reset.svh dv/formal/amv_formal_reset.svh
amv_axi.vh rtl/include/amv_axi.vh
amv_axi_rd_arb.v rtl/axi/amv_axi_rd_arb.v
amv_axi_rd_arb_formal.sv dv/formal/amv_axi_rd_arb_formal.sv
