// Asynchronous FIFO checker bind

bind amv_async_fifo amv_async_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_async_fifo_checker (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data)
);
