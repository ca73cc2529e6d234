// Source-line buffer checker
module amv_line_buffer_checker #(
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          lb_in_valid,
    input logic          lb_in_ready,
    input logic          lb_in_sof,
    input logic          lb_in_eol,
    input logic          lb_stop,
    input logic          lb_out_valid,
    input logic          lb_out_ready,
    input logic [ADDR_W:0] lines_complete,
    input logic [ADDR_W:0] level,
    input logic          head_sof,
    input logic          start_behind,
    input logic          seeking
);

  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // The input waits only on a full buffer, once the first cycle after reset has passed
  a_stall_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) settled && lb_in_valid && !lb_in_ready |-> level == DEPTH)
  else $error("%m: input stalled at level %0d", level);

  // Complete lines never outnumber the pixels held
  a_lines_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lines_complete <= level)
  else $error("%m: %0d complete lines in %0d pixels", lines_complete, level);

  // The stream to the warp interpolation holds until taken, except when the frame is stopped
  amv_valid_ready_checker #(
      .WIDTH(1)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n && !lb_stop),
      .valid(lb_out_valid),
      .ready(lb_out_ready),
      .data (1'b0)
  );

// A frame is passed from its start only when no later start of frame is held, so a frame that
  // ended early and was never rendered is not handed out as the next one
  a_start_is_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_out_valid && seeking |-> head_sof && !start_behind)
  else $error("%m: a start of frame passed with a later one held behind it");

endmodule
