// Asynchronous FIFO edge checker bind

// Watch what leaves the FIFO toward each side while that side runs: a reset of the other side
// must reach it only at its own clock edges.
bind amv_async_fifo amv_edge_checker #(
    .WIDTH(1),
    .NAME ("wr_ready")
) u_wr_edge_checker (
    .clk(wr_clk),
    .enable(wr_rst_n),
    .watched(wr_ready)
);

bind amv_async_fifo amv_edge_checker #(
    .WIDTH(1),
    .NAME ("rd_valid")
) u_rd_edge_checker (
    .clk(rd_clk),
    .enable(rd_rst_n),
    .watched(rd_valid)
);
