// Saliency unit checker
module amv_saliency_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sal_start,
    input logic        sal_busy,
    input logic        sal_done,
    input logic        apix_valid,
    input logic        apix_ready,
    input logic [34:0] apix_data,
    input logic [ 8:0] apix_line,
    input logic [ 8:0] ring_first_line,
    input logic        map_wr_valid,
    input logic        map_wr_ready,
    input logic        map_wr_set,
    input logic        map_wr_view,
    input logic [14:0] map_wr_vertex,
    input logic [15:0] map_wr_saliency,
    input logic [15:0] map_wr_edge
);

  // Both outer handshakes
  amv_valid_ready_checker #(
      .WIDTH(35)
  ) u_apix (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(apix_valid),
      .ready(apix_ready),
      .data (apix_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(49)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(map_wr_valid),
      .ready(map_wr_ready),
      .data ({map_wr_set, map_wr_view, map_wr_vertex, map_wr_edge, map_wr_saliency})
  );

  // A line enters only over a line that is no longer needed
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      apix_valid && apix_ready |-> {1'b0, apix_line} < {1'b0, ring_first_line} + 10'd32)
  else $error("%m: line %0d taken over a needed line", apix_line);

  // Frame control
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sal_start |-> !sal_busy)
  else $error("%m: start while busy");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !sal_busy |-> !apix_ready && !map_wr_valid)
  else $error("%m: traffic while idle");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) sal_done |=> !sal_done && !sal_busy)
  else $error("%m: done longer than a cycle");

  // Nothing moves in the first cycle after reset
  a_reset_quiet :
  assert property (@(posedge clk) $rose(rst_n) |-> !apix_ready && !map_wr_valid)
  else $error("%m: traffic in the first cycle after reset");

endmodule
