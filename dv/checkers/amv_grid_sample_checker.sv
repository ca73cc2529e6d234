// Grid sampler checker
module amv_grid_sample_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        gs_start,
    input logic        gs_busy,
    input logic        gs_done,
    input logic        in_valid,
    input logic        in_ready,
    input logic [26:0] in_sum,
    input logic [12:0] in_edge,
    input logic        map_wr_valid,
    input logic        map_wr_ready,
    input logic [14:0] map_wr_vertex,
    input logic [15:0] map_wr_saliency,
    input logic [15:0] map_wr_edge
);

  // Both handshakes
  amv_valid_ready_checker #(
      .WIDTH(40)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data ({in_sum, in_edge})
  );

  amv_valid_ready_checker #(
      .WIDTH(47)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(map_wr_valid),
      .ready(map_wr_ready),
      .data ({map_wr_vertex, map_wr_edge, map_wr_saliency})
  );

  // Start only when idle, work only while busy
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gs_start |-> !gs_busy)
  else $error("%m: start while busy");

  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !gs_busy |-> !in_ready && !map_wr_valid)
  else $error("%m: traffic while idle");

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) gs_done |-> !gs_busy)
  else $error("%m: done while still busy");

  // Nothing moves in the first cycle after reset
  a_reset_quiet :
  assert property (@(posedge clk) $rose(rst_n) |-> !in_ready && !map_wr_valid)
  else $error("%m: traffic in the first cycle after reset");

endmodule
