+incdir+rtl/include
rtl/control/amv_watchdog.v
dv/checkers/amv_watchdog_checker.sv
dv/checkers/amv_watchdog_bind.sv
dv/unit/watchdog/tb_watchdog.sv
