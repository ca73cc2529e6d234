+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/control/amv_regs.v
rtl/control/amv_config_check.v
rtl/control/amv_frame_sched.v
rtl/control/amv_watchdog.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_regs_checker.sv
dv/checkers/amv_regs_bind.sv
dv/checkers/amv_frame_sched_checker.sv
dv/checkers/amv_frame_sched_bind.sv
dv/checkers/amv_watchdog_checker.sv
dv/checkers/amv_watchdog_bind.sv
dv/unit/frame_sched_inline/tb_frame_sched_inline.sv
