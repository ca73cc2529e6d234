+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/saliency/amv_fft_twiddle.v
rtl/saliency/amv_fft_delay.v
rtl/saliency/amv_fft_mul.v
rtl/saliency/amv_fft_stage.v
rtl/saliency/amv_fft.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fft_checker.sv
dv/checkers/amv_fft_bind.sv
dv/unit/fft/tb_fft.sv
