+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/saliency/amv_sobel.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_sobel_checker.sv
dv/checkers/amv_sobel_bind.sv
dv/unit/sobel/tb_sobel.sv
