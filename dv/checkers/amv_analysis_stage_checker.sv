// Analysis stage checker
module amv_analysis_stage_checker (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,
    input logic inline_build,
    input logic abort_idle,
    input logic bin_start_allowed,
    input logic binl_w_valid,
    input logic binr_w_valid,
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
    input logic binr_done,
    input logic sal_done,
    input logic pix_valid,
    input logic pix_ready,
    input logic pix_feat_in_valid,
    input logic pix_feat_in_ready,
    input logic pix_feat_taken,
    input logic pix_sal_in_valid,
    input logic pix_sal_in_ready,
    input logic pix_sal_taken,
    input logic bin_set,
    input logic map_wr_valid,
    input logic map_wr_ready,
    input logic map_wr_set,
    input logic map_wr_view,
    input logic [14:0] map_wr_vertex,
    input logic [15:0] map_wr_saliency,
    input logic [15:0] map_wr_edge,
    input logic fr_valid,
    input logic gate_open,
    input logic go_pending,
    input logic vid_valid,
    input logic vid_ready,
    input logic vid_sof
);

  amv_valid_ready_checker #(
      .WIDTH(49)
  ) u_map_wr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(map_wr_valid),
      .ready(map_wr_ready),
      .data ({map_wr_set, map_wr_view, map_wr_vertex, map_wr_edge, map_wr_saliency})
  );


  // Count the pixels that leave the scaler and enter each branch
  int unsigned pix_count;
  int unsigned feat_count;
  int unsigned sal_count;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      pix_count  <= 0;
      feat_count <= 0;
      sal_count  <= 0;
    end else begin
      pix_count  <= pix_count + (pix_valid && pix_ready);
      feat_count <= feat_count + (pix_feat_in_valid && pix_feat_in_ready);
      sal_count  <= sal_count + (pix_sal_in_valid && pix_sal_in_ready);
    end
  end

  // Every pixel reaches each branch exactly once
  a_branch_counts :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      feat_count == pix_count + pix_feat_taken && sal_count == pix_count + pix_sal_taken)
  else
    $error(
        "%m: %0d pixels out, %0d to features, %0d to saliency", pix_count, feat_count, sal_count
    );

  a_taken_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pix_feat_taken && pix_feat_in_valid) && !(pix_sal_taken && pix_sal_in_valid))
  else $error("%m: pixel offered again to a branch that has it");

  c_features_first :
  cover property (@(posedge clk) disable iff (!rst_n) pix_feat_taken);

  c_saliency_first :
  cover property (@(posedge clk) disable iff (!rst_n) pix_sal_taken);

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

  a_map_write_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) map_wr_valid |-> busy)
  else $error("%m: map write outside a frame");

  a_map_write_set :
  assert property (@(posedge clk) disable iff (!rst_n) map_wr_valid |-> map_wr_set == bin_set)
  else $error("%m: map write to set %0d in a frame of bin set %0d", map_wr_set, bin_set);

  // Every unit ends the frame only while it runs
  a_unit_ends_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_done || scaler_done || cut_done || binl_done || binr_done || sal_done |-> busy)
  else $error("%m: a unit ended a frame outside the stage's frame");

  // Frame source: pixels reach the unpacker only inside an analysed frame
  a_source_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> busy)
  else $error("%m: pixel into the unpacker outside a frame");

  // Stream gate: a frame passes only behind an analysis start
  a_gate_opens_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_open && vid_valid && vid_ready && vid_sof |-> go_pending)
  else $error("%m: start of frame taken into the analysis without a start pulse");

  c_gate_waits :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_open && vid_valid && vid_sof && !go_pending);

  c_map_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) map_wr_valid && !map_wr_ready);

  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ana_start && busy);

// No pixel enters the units while an ended frame is aborted, so none meets old-frame state
  a_abort_no_pixel :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> abort_idle && unit_rst_n)
  else $error("%m: pixel into the unpacker during a frame abort");

  // The units are reset only with no bin write on the bus
  a_abort_bins_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_rst_n |-> !binl_aw_valid && !binr_aw_valid && !binl_w_valid && !binr_w_valid)
  else $error("%m: bin write in flight while the units are held in reset");

  // No write into a bin or map set before the solve that reads it has ended or drained
  a_bin_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(binl_aw_valid) || $rose(binr_aw_valid) |-> $past(bin_start_allowed))
  else $error("%m: bin write issued into a set that a solve still reads");

  // The inline build offers no map write that the map store would hold off, so an abort never
  // finds one waiting. The memory-to-memory build leaves the hold to the map store.
  a_map_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      inline_build && map_wr_valid && !$past(map_wr_valid && !map_wr_ready) |-> bin_start_allowed)
  else $error("%m: map write offered into a set that a solve still reads");

  // The units are reset only with no map write offered
  a_abort_map_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !unit_rst_n |-> !map_wr_valid)
  else $error("%m: map write offered while the saliency unit is held in reset");

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) !abort_idle ##1 abort_idle);

endmodule
