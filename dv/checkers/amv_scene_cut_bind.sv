// Scene-cut checker bind

bind amv_scene_cut amv_scene_cut_checker u_scene_cut_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_grid_cols(cfg_grid_cols),
    .cfg_grid_rows(cfg_grid_rows),
    .thumb_valid  (thumb_valid),
    .thumb_ready  (thumb_ready),
    .thumb_data   (thumb_data),
    .thumb_end    (thumb_end),
    .cut_abort    (cut_abort),
    .cut_done     (cut_done),
    .cut_flag     (cut_flag)
);
