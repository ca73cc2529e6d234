+incdir+rtl/include
rtl/common/amv_ram_1r1w.v
rtl/common/amv_ram_tree.v
rtl/common/amv_sync_fifo.v
rtl/saliency/amv_fft_twiddle.v
rtl/saliency/amv_fft_delay.v
rtl/saliency/amv_fft_mul.v
rtl/saliency/amv_fft_stage.v
rtl/saliency/amv_fft.v
rtl/saliency/amv_sal_mul.v
rtl/saliency/amv_phase_seed.v
rtl/saliency/amv_phase_norm.v
rtl/saliency/amv_sobel.v
rtl/saliency/amv_box_filter.v
rtl/saliency/amv_grid_sample.v
rtl/saliency/amv_qft_stripe.v
rtl/saliency/amv_saliency.v
dv/checkers/amv_valid_ready_checker.sv
dv/checkers/amv_fft_checker.sv
dv/checkers/amv_fft_bind.sv
dv/checkers/amv_sobel_checker.sv
dv/checkers/amv_sobel_bind.sv
dv/checkers/amv_box_filter_checker.sv
dv/checkers/amv_box_filter_bind.sv
dv/checkers/amv_grid_sample_checker.sv
dv/checkers/amv_grid_sample_bind.sv
dv/checkers/amv_fifo_checker.sv
dv/checkers/amv_sync_fifo_bind.sv
dv/checkers/amv_qft_stripe_checker.sv
dv/checkers/amv_qft_stripe_bind.sv
dv/checkers/amv_saliency_checker.sv
dv/checkers/amv_saliency_bind.sv
dv/unit/saliency/tb_saliency.sv
