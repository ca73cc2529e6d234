// Stripe sequencer checker bind
bind amv_qft_stripe amv_qft_stripe_checker u_qft_stripe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .qs_start       (qs_start),
    .qs_busy        (qs_busy),
    .ring_first_line(ring_first_line),
    .ring_rd_en     (ring_rd_en),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_view       (out_view),
    .out_value      (out_value),
    .out_edge       (out_edge),
    .fft_in_valid   (fft_in_valid),
    .fft_in_ready   (fft_in_ready),
    .sobel_in_valid (f_sobel_s1),
    .sobel_in_ready (sobel_in_ready),
    .sal_wr_en      (sq_valid_pipe[4]),
    .readout_busy   (readout_busy)
);
