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

endmodule
