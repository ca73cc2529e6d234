// Analysis stage checker
module amv_analysis_stage_checker (
    input logic clk,
    input logic rst_n,
    input logic ana_start,
    input logic busy,
    input logic ana_done,
    input logic rd_arvalid,
    input logic binl_aw_valid,
    input logic binr_aw_valid,
    input logic fetch_done,
    input logic scaler_done,
    input logic cut_done,
    input logic binl_done,
    input logic binr_done
);

  // One done pulse per accepted start, none without one
  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ana_done |-> !busy && $past(busy))
  else $error("%m: done pulse outside a frame");

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ana_start && !busy |=> busy)
  else $error("%m: start not taken while idle");

  // No memory traffic outside a frame
  a_read_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rd_arvalid |-> busy)
  else $error("%m: frame read outside a frame");

  a_write_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) binl_aw_valid || binr_aw_valid |-> busy)
  else $error("%m: bin write outside a frame");

  // Every unit ends the frame only while it runs
  a_unit_ends_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_done || scaler_done || cut_done || binl_done || binr_done |-> busy)
  else $error("%m: a unit ended a frame outside the stage's frame");

  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ana_start && busy);

endmodule
