[tasks]
resets
reach

[options]
resets: mode bmc
resets: depth 56
reach: mode cover
reach: depth 64
multiclock on

[engines]
resets: smtbmc yices
reach: smtbmc yices

[script]
read_slang -I . amv_async_fifo.v amv_sync_2ff.v amv_reset_sync.v amv_async_fifo_formal.sv --top amv_async_fifo_formal
prep -top amv_async_fifo_formal

[files]
amv_async_fifo.v rtl/common/amv_async_fifo.v
amv_sync_2ff.v rtl/common/amv_sync_2ff.v
amv_reset_sync.v rtl/common/amv_reset_sync.v
amv_async_fifo_formal.sv dv/formal/amv_async_fifo_formal.sv
