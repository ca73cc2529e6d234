// Solve stage checker
module amv_solve_stage_checker #(
    parameter int STATE_W = 3,
    parameter logic [STATE_W-1:0] ST_IDLE = 3'd0,
    parameter logic [STATE_W-1:0] ST_ABORT = 3'd3,
    parameter logic [STATE_W-1:0] ST_CLEAR = 3'd4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [STATE_W-1:0] state,
    input logic               solve_start,
    input logic               solve_done,
    input logic               solve_busy,
    input logic               solve_abort_req,
    input logic               solve_abort_ack,
    input logic               solve_cycles_load,
    input logic [        3:0] rd_arvalid,
    input logic [        3:0] rd_arready,
    input logic [        3:0] rd_rvalid,
    input logic               rd_rlast,
    input logic [        3:0] wr_awvalid,
    input logic [        3:0] wr_awready,
    input logic [        3:0] wr_wvalid,
    input logic [        3:0] wr_bvalid
);

  int reads_open;
  int writes_open;

  // Count the stage's open bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + $countones(rd_arvalid & rd_arready)
                  - (rd_rlast ? $countones(rd_rvalid) : 0);
      writes_open <= writes_open + $countones(wr_awvalid & wr_awready) - $countones(wr_bvalid);
    end
  end

  // Start only while idle
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n) solve_start |-> !solve_busy);

  // One outcome per solve, never both
  a_one_outcome : assert property (@(posedge clk) disable iff (!rst_n)
      !(solve_done && solve_abort_ack));
  a_ack_requested : assert property (@(posedge clk) disable iff (!rst_n)
      solve_abort_ack |-> solve_abort_req);
  a_done_idle : assert property (@(posedge clk) disable iff (!rst_n)
      solve_done || solve_abort_ack |=> !solve_busy);
  a_cycles_done : assert property (@(posedge clk) disable iff (!rst_n)
      solve_cycles_load |-> solve_done);

  // Nothing left open at either outcome
  a_done_drained : assert property (@(posedge clk) disable iff (!rst_n)
      solve_done || solve_abort_ack |-> reads_open == 0 && writes_open == 0);

  // No request once the abort has drained, and none while idle
  a_clear_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_CLEAR |-> rd_arvalid == '0 && wr_awvalid == '0 && wr_wvalid == '0);
  a_idle_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_IDLE |-> rd_arvalid == '0 && wr_awvalid == '0 && wr_wvalid == '0);

  // An abort request holds until the acknowledgement or a done pulse
  a_abort_held : assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_ABORT |-> solve_abort_req);

  // No transfer offered in reset
  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |-> rd_arvalid == '0 && wr_awvalid == '0 && wr_wvalid == '0 && !solve_done);

endmodule
