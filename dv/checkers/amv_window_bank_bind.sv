// Window bank checker bind

bind amv_window_bank amv_window_bank_checker #(
    .ADDR_W(ADDR_W)
) u_window_bank_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .op_valid  (op_valid),
    .op_clear  (op_clear),
    .op_sweep  (op_sweep),
    .op_addr   (op_addr),
    .op_weight (op_weight),
    .op_value  (op_value),
    .old_valid (old_valid),
    .old_sweep (old_sweep),
    .old_weight(old_weight),
    .old_value (old_value),
    .s1_valid  (s1_valid),
    .s1_addr   (s1_addr),
    .s1_from_s2(s1_from_s2),
    .s1_from_s3(s1_from_s3),
    .s1_from_s4(s1_from_s4),
    .s2_valid  (s2_valid),
    .s2_addr   (s2_addr),
    .s2_from_s3(s2_from_s3),
    .s3_valid  (s3_valid),
    .s3_addr   (s3_addr)
);
