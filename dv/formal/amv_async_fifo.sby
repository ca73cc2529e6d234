[tasks]
resets
reach

[options]
resets: mode prove
resets: depth 2
reach: mode cover
reach: depth 96
multiclock on

[engines]
smtbmc yices

[script]
resets: read_slang -D INVARIANTS -I . amv_async_fifo.v amv_sync_2ff.v amv_reset_sync.v amv_async_fifo_formal.sv --top amv_async_fifo_formal
reach: read_slang -I . amv_async_fifo.v amv_sync_2ff.v amv_reset_sync.v amv_async_fifo_formal.sv --top amv_async_fifo_formal
prep -top amv_async_fifo_formal

[files]
amv_async_fifo.v rtl/common/amv_async_fifo.v
amv_sync_2ff.v rtl/common/amv_sync_2ff.v
amv_reset_sync.v rtl/common/amv_reset_sync.v
amv_async_fifo_formal.sv dv/formal/amv_async_fifo_formal.sv
