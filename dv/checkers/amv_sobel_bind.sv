// Sobel checker bind
bind amv_sobel amv_sobel_checker u_sobel_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .sobel_clear(sobel_clear),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_luma    (in_luma),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_edge   (out_edge)
);
