// Setup miter for M25
module amv_ewa_setup_miter (
    input wire         clk,
    input wire         rst_n,
    input wire         set_en,
    input wire         set_in_valid,
    input wire [139:0] set_in_data,
    input wire [  3:0] cfg_views,
    input wire [  3:0] cfg_step_a,
    input wire [  3:0] cfg_step_b,
    input wire [  3:0] cfg_offset,
    input wire [ 14:0] cfg_col_max,
    input wire [ 12:0] cfg_row_max,
    input wire [ 19:0] cfg_sigma_floor,
    input wire [119:0] cfg_candidates,
    input wire [ 35:0] cfg_inverse,
    input wire [ 59:0] cfg_row_step
);

  localparam integer OUT_W = 427;

  wire             gold_valid;
  wire [OUT_W-1:0] gold_data;
  wire             mutant_valid;
  wire [OUT_W-1:0] mutant_data;
  reg              reset_seen;

  // Hold reset in the first cycle
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Original and mutant on the same inputs
  amv_ewa_setup u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .set_en            (set_en),
      .set_in_valid      (set_in_valid),
      .set_in_data       (set_in_data),
      .cfg_views         (cfg_views),
      .cfg_step_a        (cfg_step_a),
      .cfg_step_b        (cfg_step_b),
      .cfg_offset        (cfg_offset),
      .cfg_col_max       (cfg_col_max),
      .cfg_row_max       (cfg_row_max),
      .cfg_sigma_floor   (cfg_sigma_floor),
      .cfg_candidates    (cfg_candidates),
      .cfg_inverse       (cfg_inverse),
      .cfg_row_step      (cfg_row_step),
      .set_out_valid     (gold_valid),
      .set_out_token     (gold_data[0]),
      .set_out_token_row (gold_data[12:1]),
      .set_out_kill      (gold_data[13]),
      .set_out_view      (gold_data[17:14]),
      .set_out_rgb       (gold_data[47:18]),
      .set_out_col_low   (gold_data[63:48]),
      .set_out_row_low   (gold_data[78:64]),
      .set_out_rx        (gold_data[83:79]),
      .set_out_ry        (gold_data[86:84]),
      .set_out_fx        (gold_data[92:87]),
      .set_out_fy        (gold_data[98:93]),
      .set_out_view_low  (gold_data[102:99]),
      .set_out_colour_low(gold_data[104:103]),
      .set_out_rows_per_pass(gold_data[109:105]),
      .set_out_lane_row  (gold_data[229:110]),
      .set_out_lane_cand (gold_data[349:230]),
      .set_out_ca        (gold_data[369:350]),
      .set_out_cb        (gold_data[390:370]),
      .set_out_cc        (gold_data[410:391]),
      .set_out_nf        (gold_data[426:411])
  );

  amv_ewa_setup_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .set_en            (set_en),
      .set_in_valid      (set_in_valid),
      .set_in_data       (set_in_data),
      .cfg_views         (cfg_views),
      .cfg_step_a        (cfg_step_a),
      .cfg_step_b        (cfg_step_b),
      .cfg_offset        (cfg_offset),
      .cfg_col_max       (cfg_col_max),
      .cfg_row_max       (cfg_row_max),
      .cfg_sigma_floor   (cfg_sigma_floor),
      .cfg_candidates    (cfg_candidates),
      .cfg_inverse       (cfg_inverse),
      .cfg_row_step      (cfg_row_step),
      .set_out_valid     (mutant_valid),
      .set_out_token     (mutant_data[0]),
      .set_out_token_row (mutant_data[12:1]),
      .set_out_kill      (mutant_data[13]),
      .set_out_view      (mutant_data[17:14]),
      .set_out_rgb       (mutant_data[47:18]),
      .set_out_col_low   (mutant_data[63:48]),
      .set_out_row_low   (mutant_data[78:64]),
      .set_out_rx        (mutant_data[83:79]),
      .set_out_ry        (mutant_data[86:84]),
      .set_out_fx        (mutant_data[92:87]),
      .set_out_fy        (mutant_data[98:93]),
      .set_out_view_low  (mutant_data[102:99]),
      .set_out_colour_low(mutant_data[104:103]),
      .set_out_rows_per_pass(mutant_data[109:105]),
      .set_out_lane_row  (mutant_data[229:110]),
      .set_out_lane_cand (mutant_data[349:230]),
      .set_out_ca        (mutant_data[369:350]),
      .set_out_cb        (mutant_data[390:370]),
      .set_out_cc        (mutant_data[410:391]),
      .set_out_nf        (mutant_data[426:411])
  );

  // Compare the outputs
  assert property (@(posedge clk) !reset_seen || gold_valid == mutant_valid);
  assert property (@(posedge clk) !reset_seen || !gold_valid || gold_data == mutant_data);

endmodule
