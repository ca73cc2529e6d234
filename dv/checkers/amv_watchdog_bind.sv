// Watchdog checker bind

bind amv_watchdog amv_watchdog_checker u_watchdog_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .solve_start    (solve_start),
    .solve_done     (solve_done),
    .solve_abort_req(solve_abort_req),
    .solve_abort_ack(solve_abort_ack),
    .solve_aborted  (solve_aborted),
    .running_q      (running_q)
);
