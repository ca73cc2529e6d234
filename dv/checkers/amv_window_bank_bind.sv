// Window bank checker bind

bind amv_window_bank amv_window_bank_checker #(
    .ADDR_W(ADDR_W),
    .LEVELS(LEVELS)
) u_window_bank_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op_valid),
    .op_clear    (op_clear),
    .op_sweep    (op_sweep),
    .op_addr     (op_addr),
    .op_weight   (op_weight),
    .op_value    (op_value),
    .old_valid   (old_valid),
    .old_sweep   (old_sweep),
    .old_weight  (old_weight),
    .old_value   (old_value),
    .stage_valid (stage_valid),
    .stage_clear (stage_clear),
    .stage_sweep (stage_sweep),
    .stage_addr  (stage_addr),
    .stage_weight(stage_weight),
    .stage_value (stage_value),
    .stage_near  (stage_near),
    .stage_far   (stage_far),
    .stage_pick  (stage_pick),
    .add_base    (add_base),
    .write_word  (write_word),
    .history     (history),
    .ram_word    (ram_word),
    .ram_valid   (ram_valid),
    .base_word   (base_word)
);
