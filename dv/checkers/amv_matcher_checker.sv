// Matcher checker
module amv_matcher_checker #(
    parameter int REC_W = 66
) (
    input logic             clk,
    input logic             rst_n,
    input logic             feat_ready,
    input logic             left_valid,
    input logic             left_ready,
    input logic [REC_W-1:0] left_data,
    input logic             right_valid,
    input logic             right_ready,
    input logic [REC_W-1:0] right_data
);

  // Hold both streams until taken
  amv_valid_ready_checker #(
      .WIDTH(REC_W)
  ) u_left (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(left_valid),
      .ready(left_ready),
      .data (left_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(REC_W)
  ) u_right (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(right_valid),
      .ready(right_ready),
      .data (right_data)
  );

  // Refuse features during reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !feat_ready)
  else $error("%m: feature taken during reset");

  // A match has a confidence and a marker has none
  a_left_confidence :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_valid |-> (left_data[64] == (left_data[63:56] == 8'd0)))
  else $error("%m: left record confidence and marker disagree");

  a_right_confidence :
  assert property (@(posedge clk) disable iff (!rst_n)
      right_valid |-> (right_data[64] == (right_data[63:56] == 8'd0)))
  else $error("%m: right record confidence and marker disagree");

endmodule
