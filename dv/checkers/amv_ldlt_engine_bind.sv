// LDLT engine checker bind

bind amv_ldlt_engine amv_ldlt_engine_checker #(
    .LANES(LANES)
) u_ldlt_engine_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .busy         (busy),
    .cfg_n        (cfg_n),
    .cfg_p        (cfg_p),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .out_last     (out_last),
    .issue_l      (issue_l),
    .l_row        (l_row),
    .issue_w      (issue_w),
    .w_has_l      (w_has_l),
    .band_row     (band_row),
    .row_pending  (row_pending),
    .recip_valid  (recip_valid),
    .recip_parity (recip_parity),
    .recip_column (recip_column),
    .mul_in_valid (mul_in_valid),
    .dot_parity   (dot_parity),
    .dot_column   (dot_column),
    .fifo_push    (u_record.read_valid_s1),
    .fifo_in_ready(u_record.fifo_in_ready)
);
