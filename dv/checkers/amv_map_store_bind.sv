// Map store checker bind

bind amv_map_store amv_map_store_checker #(
    .LATENCY(LATENCY)
) u_map_store_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .map_set_busy   (map_set_busy),
    .map_wr_valid   (map_wr_valid),
    .map_wr_ready   (map_wr_ready),
    .map_wr_set     (map_wr_set),
    .map_wr_view    (map_wr_view),
    .map_wr_vertex  (map_wr_vertex),
    .map_wr_saliency(map_wr_saliency),
    .map_wr_edge    (map_wr_edge),
    .map_rd_en      (map_rd_en),
    .map_rd_set     (map_rd_set),
    .map_rd_vertex  (map_rd_vertex),
    .map_rd_valid   (map_rd_valid),
    .map_rd_data    (map_rd_data),
    .store_valid    (store_valid),
    .store_set      (store_bank[1]),
    .bank_rd_en     (bank_rd_en),
    .bank_rd_valid  (bank_rd_valid)
);
