// Reset synchronizer checker bind

bind amv_reset_sync amv_reset_sync_checker u_reset_sync_checker (
    .clk        (clk),
    .rst_async_n(rst_async_n),
    .meta       (u_sync.meta),
    .rst_sync_n (rst_sync_n)
);
