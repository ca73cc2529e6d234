// Asynchronous FIFO checker bind

bind amv_async_fifo amv_async_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_async_fifo_checker (
    .wr_clk         (wr_clk),
    .wr_rst_n       (wr_rst_n),
    .wr_valid       (wr_valid),
    .wr_ready       (wr_ready),
    .wr_data        (wr_data),
    .rd_clk         (rd_clk),
    .rd_rst_n       (rd_rst_n),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .wr_bin         (wr_bin),
    .wr_gray        (wr_gray),
    .wr_rd_gray_meta(wr_rd_gray_meta),
    .wr_rd_gray     (wr_rd_gray),
    .wr_open        (wr_open),
    .wr_peer_ack    (wr_peer_ack),
    .rd_bin         (rd_bin),
    .rd_gray        (rd_gray),
    .rd_wr_gray_meta(rd_wr_gray_meta),
    .rd_wr_gray     (rd_wr_gray),
    .rd_cleared     (rd_cleared),
    .rd_ack         (rd_ack),
    .rd_hold        (rd_hold),
    .mem            (mem),
    .wr_hold_n      (wr_hold_n),
    .rd_hold_n      (rd_hold_n),
    .wr_close_req   (wr_close_flag),
    .wr_close_busy  (wr_close_flag | wr_close_ack),
    .wr_link_rst_n  (wr_link_rst_n),
    .rd_close_req   (rd_close_req),
    .rd_close_busy  (rd_close_req | rd_close_wait),
    .rd_link_rst_n  (rd_link_rst_n)
);
