// Watchdog checker
module amv_watchdog_checker (
    input logic clk,
    input logic rst_n,
    input logic solve_start,
    input logic solve_done,
    input logic solve_abort_req,
    input logic solve_abort_ack,
    input logic solve_aborted,
    input logic running_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Abort request only for a running solve, held until it drains or finishes
  a_abort_running :
  assert property (solve_abort_req |-> running_q);
  a_abort_held :
  assert property (solve_abort_req && !solve_done && !solve_abort_ack |=> solve_abort_req);
  a_aborted_after_ack :
  assert property (solve_aborted |-> $past(solve_abort_req && solve_abort_ack));
  a_aborted_one_cycle :
  assert property (solve_aborted |=> !solve_aborted);

  // The solve stage keeps its own rules
  a_start_idle :
  assert property (solve_start |-> !running_q);
  a_done_running :
  assert property (solve_done |-> running_q);
  a_ack_requested :
  assert property (solve_abort_ack |-> solve_abort_req);

  c_abort :
  cover property (solve_aborted);

endmodule
