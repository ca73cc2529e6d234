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
    .old_value (old_value)
);
