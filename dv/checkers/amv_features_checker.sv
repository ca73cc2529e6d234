// Features unit checker
module amv_features_checker #(
    parameter int FEAT_W = 293
) (
    input logic              clk,
    input logic              rst_n,
    input logic              pix_valid,
    input logic              pix_ready,
    input logic              feat_valid,
    input logic              feat_ready,
    input logic [FEAT_W-1:0] feat_data,
    input logic              commit,
    input logic              view_t1,
    input logic              parity_t1,
    input logic [       3:0] full
);

  // Hold the output until taken
  amv_valid_ready_checker #(
      .WIDTH(FEAT_W)
  ) u_feat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(feat_valid),
      .ready(feat_ready),
      .data (feat_data)
  );

  // Refuse pixels during reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pix_ready)
  else $error("%m: pixel taken during reset");

  // A feature carries a score and a marker carries none
  a_feature_score :
  assert property (@(posedge clk) disable iff (!rst_n)
      feat_valid && !feat_data[291] |-> feat_data[33:18] != 16'd0)
  else $error("%m: feature without a score");

  a_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      feat_valid && feat_data[291] |-> feat_data[289:18] == '0 && feat_data[8:0] == 9'd0)
  else $error("%m: marker with payload");

  // Never update a tile-row buffer that waits for emission
  a_no_insert_full :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !full[{view_t1, parity_t1}])
  else $error("%m: insertion into a full tile-row buffer");

endmodule
