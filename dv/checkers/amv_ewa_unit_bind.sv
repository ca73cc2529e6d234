// EWA unit checker bind

bind amv_ewa_unit amv_ewa_unit_checker u_ewa_unit_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ewa_frame_start(ewa_frame_start),
    .ewa_in_valid   (ewa_in_valid),
    .ewa_in_ready   (ewa_in_ready),
    .ewa_in_data    (ewa_in_data),
    .ewa_out_valid  (ewa_out_valid),
    .ewa_out_ready  (ewa_out_ready),
    .ewa_out_mask   (ewa_out_mask),
    .ewa_out_data   (ewa_out_data),
    .ewa_weight_sum (ewa_weight_sum),
    .lat_ready      (lat_ready),
    .set_en         (set_en),
    .pipe_en        (pipe_en)
);
