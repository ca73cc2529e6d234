[tasks]
safety
progress

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
safety: read_slang -I . amv_axi_guard.v amv_reg_slice.v amv_reset_sync.v amv_sync_2ff.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_guard_formal.sv --top amv_axi_guard_formal
progress: read_slang -D PROGRESS -I . amv_axi_guard.v amv_reg_slice.v amv_reset_sync.v amv_sync_2ff.v amv_sync_fifo.v amv_ram_1r1w.v amv_axi_guard_formal.sv --top amv_axi_guard_formal
prep -top amv_axi_guard_formal

[files]
amv_axi.vh rtl/include/amv_axi.vh
amv_axi_guard.v rtl/axi/amv_axi_guard.v
amv_reg_slice.v rtl/common/amv_reg_slice.v
amv_reset_sync.v rtl/common/amv_reset_sync.v
amv_sync_2ff.v rtl/common/amv_sync_2ff.v
amv_sync_fifo.v rtl/common/amv_sync_fifo.v
amv_ram_1r1w.v rtl/common/amv_ram_1r1w.v
amv_axi_guard_formal.sv dv/formal/amv_axi_guard_formal.sv
