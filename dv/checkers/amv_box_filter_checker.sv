// Box filter checker
module amv_box_filter_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        box_clear,
    input logic        in_valid,
    input logic        in_ready,
    input logic [32:0] in_data,
    input logic        out_valid,
    input logic        out_ready,
    input logic [39:0] out_data
);

  // Both handshakes
  amv_valid_ready_checker #(
      .WIDTH(33)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(40)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Nothing is taken during a clear
  a_clear_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) box_clear |-> !in_ready)
  else $error("%m: value taken during a clear");

endmodule
