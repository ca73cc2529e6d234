+incdir+rtl/include
rtl/common/amv_reset_sync.v
rtl/common/amv_sync_2ff.v
rtl/common/amv_sync_fifo.v
rtl/common/amv_reg_slice.v
rtl/common/amv_ram_1r1w.v
rtl/common/amv_async_fifo.v
rtl/control/amv_config_check.v
rtl/control/amv_regs.v
rtl/control/amv_frame_sched.v
rtl/control/amv_watchdog.v
rtl/axi/amv_axi_rd_arb.v
rtl/axi/amv_axi_wr_arb.v
rtl/axi/amv_axi_guard.v
rtl/input/amv_stream_in.v
rtl/render/amv_panel_out.v
rtl/top/amv_core.v
rtl/top/amv_inline_top.v
