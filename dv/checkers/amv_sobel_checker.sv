// Sobel checker
module amv_sobel_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sobel_clear,
    input logic        in_valid,
    input logic        in_ready,
    input logic [ 7:0] in_luma,
    input logic        out_valid,
    input logic        out_ready,
    input logic [12:0] out_edge
);

  // Both handshakes
  amv_valid_ready_checker #(
      .WIDTH(8)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_luma)
  );

  amv_valid_ready_checker #(
      .WIDTH(13)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_edge)
  );

  // Nothing is taken during a clear
  a_clear_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) sobel_clear |-> !in_ready)
  else $error("%m: pixel taken during a clear");

  // The estimate never exceeds its range
  a_edge_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_edge <= 13'd5737)
  else $error("%m: edge value out of range");

endmodule
