// Frame scheduler checker
module amv_frame_sched_checker (
    input logic clk,
    input logic rst_n,
    input logic ctrl_enable,
    input logic ctrl_stop,
    input logic slot_start,
    input logic ana_start,
    input logic solve_start,
    input logic render_start,
    input logic ana_done,
    input logic solve_done,
    input logic solve_aborted,
    input logic render_done,
    input logic ana_busy_q,
    input logic solve_busy_q,
    input logic render_busy_q,
    input logic solve_pending_q,
    input logic solve_abandon_q,
    input logic solve_bin_set_q,
    input logic render_pending_q,
    input logic render_abandon_q,
    input logic [1:0] bin_set_busy,
    input logic [1:0] solve_warp_slot,
    input logic [1:0] render_warp_slot,
    input logic render_warp_valid,
    input logic [1:0] newest_q,
    input logic newest_valid_q,
    input logic r_truncated_q,
    input logic view_changed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slots start only when allowed, stages one at a time
  a_slot_allowed :
  assert property (slot_start |-> ctrl_enable && !ctrl_stop);
  a_ana_pulse :
  assert property (ana_start |=> !ana_start);
  a_solve_pulse :
  assert property (solve_start |=> !solve_start);
  a_render_pulse :
  assert property (render_start |=> !render_start);
  a_slot_idle :
  assert property (slot_start |-> !ana_busy_q && !solve_pending_q && !render_pending_q &&
                   (!solve_busy_q || solve_abandon_q) && (!render_busy_q || render_abandon_q));

  // A render starts only after the render of an ended frame is done
  a_render_after_clear :
  assert property (render_start |-> $past(!render_busy_q));

  // A solve starts only after the solve before it has ended or drained, so no write response of
  // an aborted solve is counted for the next one, and its warp slot is not chosen before
  a_solve_after_drain :
  assert property (solve_start |-> $past(!solve_busy_q));

  // The set that a draining solve reads stays busy until the drain ends
  a_set_busy_while_draining :
  assert property (solve_busy_q |-> bin_set_busy[solve_bin_set_q]);

  // Stages answer only while started
  a_ana_done_busy :
  assert property (ana_done |-> ana_busy_q);
  a_solve_done_busy :
  assert property (solve_done |-> solve_busy_q);
  a_render_done_busy :
  assert property (render_done |-> render_busy_q);

  // At most one bin set is read at a time
  a_bin_set_one :
  assert property (bin_set_busy != 2'b11);

  // A solve never writes the newest complete warp or the one being rendered
  a_write_not_newest :
  assert property (solve_start && newest_valid_q |-> solve_warp_slot != newest_q);
  a_write_not_rendered :
  assert property (
      solve_start && render_busy_q && render_warp_valid |-> solve_warp_slot != render_warp_slot);
  a_slot_range :
  assert property (solve_start |-> solve_warp_slot != 2'd3);

  c_abort :
  cover property (solve_aborted);

  c_solve_after_drain :
  cover property (solve_start && $past(solve_pending_q));

  // Solve of a frame at a new view size right behind a truncated frame
  c_trunc_resize :
  cover property (solve_start && r_truncated_q && view_changed);

endmodule
