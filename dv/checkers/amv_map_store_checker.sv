// Map store checker
module amv_map_store_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] map_set_busy,
    input logic        map_wr_valid,
    input logic        map_wr_ready,
    input logic        map_wr_set,
    input logic        map_wr_view,
    input logic [14:0] map_wr_vertex,
    input logic [15:0] map_wr_saliency,
    input logic [15:0] map_wr_edge,
    input logic [ 1:0] map_rd_en,
    input logic        map_rd_set
);

  logic write;
  assign write = map_wr_valid && map_wr_ready;

  // Never write a set that a solve reads
  a_write_free : assert property (@(posedge clk) disable iff (!rst_n)
      write |-> !map_set_busy[map_wr_set])
  else $error("%m: map set %0d written while its solve reads it", map_wr_set);

  a_no_overlap : assert property (@(posedge clk) disable iff (!rst_n)
      !(write && map_rd_en != 2'b00 && map_wr_set == map_rd_set))
  else $error("%m: map set read and written in one cycle");

  // Reads come only from the set of the running solve
  a_read_busy : assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_en != 2'b00 |-> map_set_busy[map_rd_set])
  else $error("%m: map set %0d read outside its solve", map_rd_set);

  // The writer holds a sample until it is taken
  a_write_hold : assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_valid && !map_wr_ready |=> map_wr_valid &&
      $stable({map_wr_set, map_wr_view, map_wr_vertex, map_wr_saliency, map_wr_edge}))
  else $error("%m: map write dropped before ready");

  a_reset_quiet : assert property (@(posedge clk) !rst_n |-> !map_wr_ready)
  else $error("%m: map write taken in reset");

endmodule
