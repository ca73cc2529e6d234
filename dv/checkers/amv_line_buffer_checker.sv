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
    input logic          push,
    input logic          pop,
    input logic [ADDR_W:0] lines_complete,
    input logic [ADDR_W-1:0] stored,
    input logic          head_sof,
    input logic          start_behind,
    input logic          seeking
);

  logic settled;
  logic stopped;
  logic [ADDR_W+1:0] level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // A stop takes the stream down in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stopped <= 1'b0;
    else stopped <= lb_stop;
  end

  // Count the pixels held, in the RAM, the packer and the head pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level <= '0;
    else level <= level + (ADDR_W + 2)'(push) - (ADDR_W + 2)'(pop);
  end

  // The input waits only on a full RAM of pixel pairs, once the first cycle after reset has passed
  a_stall_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) settled && lb_in_valid && !lb_in_ready |-> stored == DEPTH / 2)
  else $error("%m: input stalled with %0d pairs stored", stored);

  // Complete lines never outnumber the pixels held
  a_lines_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (ADDR_W + 2)'(lines_complete) <= level)
  else $error("%m: %0d complete lines in %0d pixels", lines_complete, level);

  // The pixels held never outnumber the room of the RAM, the packer and the head pairs
  a_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH + 9)
  else $error("%m: %0d pixels held", level);

  // The stream to the warp interpolation holds until taken, except when the frame is stopped
  amv_valid_ready_checker #(
      .WIDTH(1)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n && !lb_stop && !stopped),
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
