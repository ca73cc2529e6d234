// FFT core checker bind
bind amv_fft amv_fft_checker u_fft_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fft_clear  (fft_clear),
    .fft_length (fft_length),
    .fft_inverse(fft_inverse),
    .fft_halve  (fft_halve),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    ({in_keep, in_re, in_im}),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   ({out_re, out_im})
);
