[tasks]
depth2
depth4
late2
late4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -I . amv_sync_fifo.v amv_ram_1r1w.v amv_sync_fifo_formal.sv --top amv_sync_fifo_formal
depth4: read_slang -D DEPTH4 -I . amv_sync_fifo.v amv_ram_1r1w.v amv_sync_fifo_formal.sv --top amv_sync_fifo_formal
late2: read_slang -D LATE_POP -I . amv_sync_fifo.v amv_ram_1r1w.v amv_sync_fifo_formal.sv --top amv_sync_fifo_formal
late4: read_slang -D LATE_POP -D DEPTH4 -I . amv_sync_fifo.v amv_ram_1r1w.v amv_sync_fifo_formal.sv --top amv_sync_fifo_formal
prep -top amv_sync_fifo_formal

[files]
amv_formal_reset.svh dv/formal/amv_formal_reset.svh
amv_sync_fifo.v rtl/common/amv_sync_fifo.v
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_sync_fifo_formal.sv dv/formal/amv_sync_fifo_formal.sv
