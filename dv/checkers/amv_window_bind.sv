// Window checker bind

bind amv_window amv_window_checker #(
    .UNITS (UNITS),
    .BANKS (BANKS),
    .ADDR_W(ADDR_W)
) u_window_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .win_frame_start(win_frame_start),
    .unit_take      (unit_take),
    .unit_late      (unit_late),
    .unit_early     (unit_early),
    .unit_record    (unit_record),
    .unit_addr      (unit_addr),
    .route_valid    (route_valid),
    .route_clear    (route_clear),
    .route_addr     (route_addr),
    .route_weight   (route_weight),
    .taken_weight   (taken_weight),
    .late_weight    (late_weight),
    .early_weight   (early_weight),
    .win_sum_in     (win_sum_in),
    .win_sum_late   (win_sum_late),
    .win_sum_early  (win_sum_early)
);
