// Grid sampler checker bind
bind amv_grid_sample amv_grid_sample_checker u_grid_sample_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .gs_start       (gs_start),
    .gs_busy        (gs_busy),
    .gs_done        (gs_done),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_sum         (in_sum),
    .in_edge        (in_edge),
    .map_wr_valid   (map_wr_valid),
    .map_wr_ready   (map_wr_ready),
    .map_wr_vertex  (map_wr_vertex),
    .map_wr_saliency(map_wr_saliency),
    .map_wr_edge    (map_wr_edge)
);
