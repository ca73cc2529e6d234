// Saliency unit checker bind
bind amv_saliency amv_saliency_checker u_saliency_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .sal_start      (sal_start),
    .sal_busy       (sal_busy),
    .sal_done       (sal_done),
    .apix_valid     (apix_valid),
    .apix_ready     (apix_ready),
    .apix_data      (apix_data),
    .apix_line      (apix_line),
    .ring_first_line(ring_first_line),
    .map_wr_valid   (map_wr_valid),
    .map_wr_ready   (map_wr_ready),
    .map_wr_set     (map_wr_set),
    .map_wr_view    (map_wr_view),
    .map_wr_vertex  (map_wr_vertex),
    .map_wr_saliency(map_wr_saliency),
    .map_wr_edge    (map_wr_edge)
);
