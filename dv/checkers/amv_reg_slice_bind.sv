// Register slice checker bind

bind amv_reg_slice amv_valid_ready_checker #(
    .WIDTH(WIDTH)
) u_slice_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);
