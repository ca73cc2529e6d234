// Binner checker bind

bind amv_binner amv_binner_checker #(
    .WIN_ADDR_W (WIN_ADDR_W),
    .WIN_LATENCY(WIN_LATENCY)
) u_binner_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .bin_start_allowed(bin_start_allowed),
    .match_valid      (match_valid),
    .match_ready      (match_ready),
    .match_data       (match_data),
    .aw_valid         (aw_valid),
    .aw_ready         (aw_ready),
    .aw_addr          (aw_addr),
    .aw_len           (aw_len),
    .w_valid          (w_valid),
    .w_ready          (w_ready),
    .w_data           (w_data),
    .w_strb           (w_strb),
    .b_valid          (b_valid),
    .bin_done         (bin_done),
    .bin_dropped      (bin_dropped),
    .valid_s4         (valid_s4),
    .mark_s4          (mark_s4),
    .row_offset_s4    (row_offset_s4),
    .win_rd_en        (valid_s5),
    .win_rd_addr      (win_addr_s5),
    .win_rd_valid     (win_rd_valid),
    .win_rd_data      (win_rd_data),
    .win_wr_en        (valid_s7 && !flush_s7),
    .win_wr_addr      (win_addr_s7),
    .win_wr_data      (word_s7)
);
