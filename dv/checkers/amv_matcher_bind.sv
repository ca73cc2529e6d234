// Matcher checker bind

bind amv_matcher amv_matcher_checker u_matcher_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .feat_ready (feat_ready),
    .left_valid (left_valid),
    .left_ready (left_ready),
    .left_data  (left_data),
    .right_valid(right_valid),
    .right_ready(right_ready),
    .right_data (right_data)
);
