// Features unit checker bind

bind amv_features amv_features_checker u_features_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pix_valid (pix_valid),
    .pix_ready (pix_ready),
    .feat_valid(feat_valid),
    .feat_ready(feat_ready),
    .feat_data (feat_data),
    .commit    (u_tile_cap.commit),
    .view_t1   (u_tile_cap.view_t1),
    .parity_t1 (u_tile_cap.parity_t1),
    .full      (u_tile_cap.full)
);
