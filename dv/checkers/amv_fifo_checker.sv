// Synchronous FIFO checker
module amv_fifo_checker #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [ ADDR_W:0] level
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else $error("%m: level %0d above depth %0d", level, DEPTH);

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) level == DEPTH |-> !in_ready)
  else $error("%m: ready while full");

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) level == 0 |-> !out_valid)
  else $error("%m: output valid while empty");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("%m: level does not follow pushes and pops");

  // Output handshake
  amv_valid_ready_checker #(
      .WIDTH(WIDTH)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Ready is the registered room flag, the word shown is the oldest one held, and the oldest
  // word is never hidden for more than HIDE_MAX cycles, as the FIFO model of the proofs assumes
  localparam int HIDE_MAX = 2;
  logic [WIDTH-1:0] held_words[$];
  logic [WIDTH-1:0] oldest;
  int unsigned      held_count;
  int unsigned      hidden;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_words.delete();
      hidden = 0;
    end else begin
      hidden = (held_words.size() != 0 && !out_valid) ? hidden + 1 : 0;
      if (pop && held_words.size() != 0) void'(held_words.pop_front());
      if (push) held_words.push_back(in_data);
    end
    held_count = held_words.size();
    oldest = held_count != 0 ? held_words[0] : '0;
  end

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == (level != DEPTH))
  else $error("%m: ready %0b at level %0d", in_ready, level);

  a_shown_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held_count != 0 && out_data === oldest)
  else $error("%m: shown word is not the oldest one held");

  a_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) hidden <= HIDE_MAX)
  else $error("%m: oldest word hidden for %0d cycles", hidden);

endmodule
