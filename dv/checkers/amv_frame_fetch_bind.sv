// Frame read engine checker bind

bind amv_frame_fetch amv_frame_fetch_checker u_frame_fetch_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .arvalid     (ff_arvalid),
    .arready     (ff_arready),
    .araddr      (ff_araddr),
    .arlen       (ff_arlen),
    .rvalid      (ff_rvalid),
    .buf_in_ready(buf_in_ready),
    .reserved    (reserved),
    .out_valid   (ff_out_valid),
    .out_ready   (ff_out_ready),
    .out_record  ({ff_out_sof, ff_out_eol, ff_out_data}),
    .busy        (busy),
    .start       (ff_start)
);
