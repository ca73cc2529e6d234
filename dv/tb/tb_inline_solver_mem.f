-f dv/tb/tb_inline.f
dv/checkers/amv_solver_mem_checker.sv
dv/checkers/amv_solver_mem_bind.sv
