// Panel output checker bind

bind amv_panel_out amv_panel_out_checker u_panel_out_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .panel_clk       (panel_clk),
    .panel_rst_n     (panel_rst_n),
    .cfg_panel_h     (cfg_panel_h),
    .frame_start     (po_frame_start),
    .grant           (po_retire_grant),
    .row_open        (row_open),
    .rows_granted    (rows_granted),
    .in_valid        (po_in_valid),
    .in_ready        (po_in_ready),
    .in_record       ({po_in_eol, po_in_sof, po_in_data}),
    .discard         (discard),
    .drop            (drop),
    .fifo_wr_valid   (fifo_wr_valid),
    .discard_inc     (po_discard_inc),
    .underrun_pending(underrun_pending),
    .vout_tvalid     (vout_tvalid),
    .vout_tready     (vout_tready),
    .vout_record     ({vout_tlast, vout_tuser, vout_tdata})
);
