// Port guard edge checker bind

// Watch every input of the registers that only por_n resets: the accept strobes, the words that
// the slices and the length queue take, and the next values of the counters.
bind amv_axi_guard amv_edge_checker #(
    .WIDTH(10 + 2 * ADDR_CH_W + W_CH_W + READS_W + WRITES_W + BURST_LEN_W),
    .NAME ("an input of the por_n registers")
) u_guard_edge_checker (
    .clk(clk),
    .enable(por_sync_n),
    .watched({
      ar_accept,
      aw_accept,
      w_accept,
      w_in_valid,
      beat_last,
      r_done,
      b_done,
      aw_issued,
      m_axi_wvalid & m_axi_wready & m_axi_wlast,
      idle_now,
      core_arid,
      core_araddr,
      core_arlen,
      core_awid,
      core_awaddr,
      core_awlen,
      w_in_data,
      reads + {{(READS_W - 1) {1'b0}}, ar_accept} - {{(READS_W - 1) {1'b0}}, r_done},
      writes + {{(WRITES_W - 1) {1'b0}}, aw_accept} - {{(WRITES_W - 1) {1'b0}}, b_done},
      beat_last ? {BURST_LEN_W{1'b0}} : beat + 1'b1
    })
);
