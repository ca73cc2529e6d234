+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_sync_fifo.v
rtl/control/amv_regs.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_regs_checker.sv
dv/checkers/amv_regs_bind.sv
dv/unit/ctrl_regs/tb_ctrl_regs.sv
