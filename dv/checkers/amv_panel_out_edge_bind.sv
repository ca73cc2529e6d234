// Panel output edge checker bind

// Watch the signals that reach registers of each side while that side runs: the input handshake
// toward the normalizer, the window and the banks on the core clock, and the FIFO output and the
// underrun step on the panel clock, which a panel reset does not clear.
bind amv_panel_out amv_edge_checker #(
    .WIDTH(2),
    .NAME ("po_in_ready or take")
) u_core_edge_checker (
    .clk(clk),
    .enable(rst_n),
    .watched({po_in_ready, take})
);

bind amv_panel_out amv_edge_checker #(
    .WIDTH(2),
    .NAME ("the FIFO output")
) u_panel_edge_checker (
    .clk(panel_clk),
    .enable(panel_rst_n),
    .watched({fifo_rd_valid, fifo_rd_ready})
);

bind amv_panel_out amv_edge_checker #(
    .WIDTH(1),
    .NAME ("the underrun step")
) u_underrun_edge_checker (
    .clk(panel_clk),
    .enable(core_up_panel),
    .watched(underrun_cycle)
);
