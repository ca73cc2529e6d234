// Frame writer checker bind

bind amv_frame_writer amv_frame_writer_checker u_frame_writer_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (fw_in_valid),
    .in_ready   (fw_in_ready),
    .in_record  ({fw_in_eol, fw_in_sof, fw_in_data}),
    .pix_x      (pix_x),
    .pix_y      (pix_y),
    .last_x     (last_x),
    .aw_valid   (aw_valid),
    .aw_ready   (aw_ready),
    .aw_addr    (aw_addr),
    .aw_len     (aw_len),
    .w_valid    (w_valid),
    .w_ready    (w_ready),
    .w_beat     ({w_strb, w_data}),
    .burst_push (burst_push),
    .burst_len  (burst_len),
    .buf_level  (buf_level),
    .b_valid    (b_valid),
    .outstanding(outstanding)
);
