// Backward substitution checker bind

bind amv_back_sub amv_back_sub_checker #(
    .COL_W (COL_W),
    .BAND_W(AMV_BAND_W),
    .LANES (LANES)
) u_back_sub_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .aborting     (aborting),
    .cfg_n        (cfg_n),
    .cfg_p        (cfg_p),
    .busy         (busy),
    .done         (done),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .out_index    (out_index),
    .issue        (issue),
    .record_full  (record_full),
    .dot_valid    (dot_valid),
    .fifo_push    (fix_valid & ~stopping),
    .fifo_in_ready(u_out.in_ready)
);
