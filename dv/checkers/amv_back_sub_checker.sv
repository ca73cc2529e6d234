// Backward substitution checker
module amv_back_sub_checker #(
    parameter int COL_W  = 15,
    parameter int BAND_W = 7,
    parameter int LANES  = 111
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              aborting,
    input logic [ COL_W-1:0] cfg_n,
    input logic [BAND_W-1:0] cfg_p,
    input logic              busy,
    input logic              done,
    input logic              in_valid,
    input logic              in_ready,
    input logic [     255:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [      31:0] out_data,
    input logic [ COL_W-1:0] out_index,
    input logic              issue,
    input logic              record_full,
    input logic              dot_valid,
    input logic              fifo_push,
    input logic              fifo_in_ready
);

  logic [ COL_W-1:0] problem_n;
  logic [   COL_W:0] outputs;
  logic              counting;
  logic [   COL_W:0] issued;
  logic [   COL_W:0] results;
  logic              halted;
  logic              out_waited;
  logic              in_waited;
  logic [COL_W+31:0] out_word_before;
  logic [     255:0] in_beat_before;

  // Count warp words of the running problem; an abort ends the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outputs   <= '0;
      counting  <= 1'b0;
      problem_n <= '0;
    end else if (start && !busy && !aborting) begin
      outputs   <= '0;
      counting  <= 1'b1;
      problem_n <= cfg_n;
    end else begin
      if (aborting) counting <= 1'b0;
      if (out_valid && out_ready) outputs <= outputs + 1'b1;
    end
  end

  // Count columns issued and x values returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued  <= '0;
      results <= '0;
    end else if (start && !busy) begin
      issued  <= '0;
      results <= '0;
    end else begin
      if (issue) issued <= issued + 1'b1;
      if (dot_valid) results <= results + 1'b1;
    end
  end

  // Model the abort: from the cycle after aborting until the unit is idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted <= 1'b0;
    end else if (!busy) begin
      halted <= 1'b0;
    end else if (aborting) begin
      halted <= 1'b1;
    end
  end

  // Note a transfer that waited for ready and what it carried
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_waited <= 1'b0;
      in_waited  <= 1'b0;
    end else begin
      out_waited <= out_valid && !out_ready;
      in_waited  <= in_valid && !in_ready;
    end
  end

  always_ff @(posedge clk) begin
    out_word_before <= {out_index, out_data};
    in_beat_before  <= in_data;
  end

  // Offer nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      assert ((in_ready !== 1'b1) && (out_valid !== 1'b1))
      else $error("back sub: handshake active in reset");
    end
  end

  // Problem size in range
  a_config :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (start && !busy && !aborting) |-> (cfg_n >= 1 && cfg_p >= 1 && cfg_p <= BAND_W'(LANES)))
  else $error("back sub: problem size out of range");

  // Warp words and record beats hold until taken, except across an abort
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || aborting || halted)
                   out_waited |-> (out_valid && ({out_index, out_data} == out_word_before)))
  else $error("back sub: warp word dropped or changed");

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || aborting || halted)
                   in_waited |-> (in_valid && (in_data == in_beat_before)))
  else $error("back sub: record beat dropped or changed by the source");

  // Records are taken only while a problem runs
  a_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> (busy && !halted))
  else $error("back sub: input ready while idle or aborting");

  a_out_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (busy && !halted))
  else $error("back sub: output valid while idle or aborting");

  // Warp words come last vertex first, one per vertex
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (counting && out_valid) |-> ({1'b0, out_index} == {1'b0, problem_n} - 1'b1 - outputs))
  else $error("back sub: warp word out of order");

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) (counting && done) |-> (outputs == {1'b0, problem_n}))
  else $error("back sub: done after %0d warp words of %0d", outputs, problem_n);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("back sub: done while busy");

  // A column issues only with its whole record
  a_issue_record :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> record_full)
  else $error("back sub: column issued before its record was complete");

  // A column issues only once x of the column before it has returned
  a_recurrence :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (issued == results + dot_valid))
  else $error("back sub: column issued before the x it needs");

  // No beat overwrites a record that waits to issue
  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && in_ready && record_full) |-> issue)
  else $error("back sub: record overwritten before its column issued");

  // Reserved room: the output FIFO never refuses a result
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("back sub: output FIFO overrun");

endmodule
