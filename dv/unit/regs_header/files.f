+incdir+rtl/include
+incdir+build/unit/regs_header
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/control/amv_regs.v
dv/unit/regs_header/tb_regs_header.sv
