[tasks]
safety
order
answer
progress

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
order: read_slang -D ORDER -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
answer: read_slang -D ANSWER -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
progress: read_slang -D PROGRESS -I . amv_axi_wr_arb.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_wr_arb_formal.sv --top amv_axi_wr_arb_formal
prep -top amv_axi_wr_arb_formal

[files]
amv_axi.vh rtl/include/amv_axi.vh
amv_axi_wr_arb.v rtl/axi/amv_axi_wr_arb.v
amv_sync_fifo.v rtl/common/amv_sync_fifo.v
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_axi_wr_arb_formal.sv dv/formal/amv_axi_wr_arb_formal.sv
