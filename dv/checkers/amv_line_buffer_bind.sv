// Source-line buffer checker bind

bind amv_line_buffer amv_line_buffer_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_line_buffer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lb_in_valid   (lb_in_valid),
    .lb_in_ready   (lb_in_ready),
    .lb_in_sof     (lb_in_sof),
    .lb_in_eol     (lb_in_eol),
    .lb_stop       (lb_stop),
    .lb_out_valid  (lb_out_valid),
    .lb_out_ready  (lb_out_ready),
    .push          (push),
    .pop           (pop),
    .lines_complete(lines_complete),
    .stored        (stored),
    .head_sof      (head_sof),
    .start_behind  (start_behind),
    .seeking       (seeking)
);
