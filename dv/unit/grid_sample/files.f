+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/saliency/amv_sal_mul.v
rtl/saliency/amv_grid_sample.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_grid_sample_checker.sv
dv/checkers/amv_grid_sample_bind.sv
dv/unit/grid_sample/tb_grid_sample.sv
