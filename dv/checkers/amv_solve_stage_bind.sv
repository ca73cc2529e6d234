// Solve stage checker bind

bind amv_solve_stage amv_solve_stage_checker #(
    .STATE_W (STATE_W),
    .ST_IDLE (ST_IDLE),
    .ST_ABORT(ST_ABORT),
    .ST_CLEAR(ST_CLEAR)
) u_solve_stage_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state),
    .solve_start      (solve_start),
    .solve_done       (solve_done),
    .solve_busy       (solve_busy),
    .solve_abort_req  (solve_abort_req),
    .solve_abort_ack  (solve_abort_ack),
    .solve_cycles_load(solve_cycles_load),
    .rd_arvalid       (rd_arvalid),
    .rd_arready       (rd_arready),
    .rd_rvalid        (rd_rvalid),
    .rd_rlast         (rd_rlast),
    .wr_awvalid       (wr_awvalid),
    .wr_awready       (wr_awready),
    .wr_wvalid        (wr_wvalid),
    .wr_bvalid        (wr_bvalid)
);
