// Render EWA unit
module amv_ewa_unit (
    clk,
    rst_n,
    ewa_frame_start,
    ewa_panel_w,
    ewa_panel_h,
    ewa_lattice,
    ewa_sigma2_disp,
    ewa_in_valid,
    ewa_in_ready,
    ewa_in_data,
    ewa_out_valid,
    ewa_out_ready,
    ewa_out_mask,
    ewa_out_data,
    ewa_weight_sum
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_regs.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire ewa_frame_start;
  input wire [AMV_PANEL_X_W-1:0] ewa_panel_w;
  input wire [AMV_PANEL_Y_W-1:0] ewa_panel_h;
  input wire [AMV_LATTICE_W-1:0] ewa_lattice;
  input wire [AMV_SIGMA2_W-1:0] ewa_sigma2_disp;
  input wire ewa_in_valid;
  output wire ewa_in_ready;
  input wire [AMV_SPLAT_W-1:0] ewa_in_data;
  output reg ewa_out_valid;
  input wire ewa_out_ready;
  output reg [AMV_GROUP_LANES-1:0] ewa_out_mask;
  output reg [AMV_GROUP_DATA_W-1:0] ewa_out_data;
  output reg [AMV_SUM_COUNTER_W-1:0] ewa_weight_sum;

  localparam integer LANES = AMV_GROUP_LANES;
  localparam integer FIELD_W = AMV_LATTICE_FIELD_W;
  localparam integer HALF_SUM_W = AMV_SUM_COUNTER_W / 2;

  // Latch the frame settings
  reg [FIELD_W-1:0] cfg_views;
  reg [FIELD_W-1:0] cfg_step_a;
  reg [FIELD_W-1:0] cfg_step_b;
  reg [FIELD_W-1:0] cfg_offset;
  reg [AMV_COL_COUNT_W-1:0] cfg_col_count;
  reg [AMV_COL_MAX_W-1:0] cfg_col_max;
  reg [AMV_PANEL_Y_W-1:0] cfg_row_count;
  reg [AMV_ROW_MAX_W-1:0] cfg_row_max;
  reg [AMV_SIGMA_FLOOR_W-1:0] cfg_sigma_floor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_views       <= {FIELD_W{1'b0}};
      cfg_step_a      <= {FIELD_W{1'b0}};
      cfg_step_b      <= {FIELD_W{1'b0}};
      cfg_offset      <= {FIELD_W{1'b0}};
      cfg_col_count   <= 14'd0;
      cfg_col_max     <= 15'd0;
      cfg_row_count   <= 12'd0;
      cfg_row_max     <= 13'd0;
      cfg_sigma_floor <= 20'd0;
    end else if (ewa_frame_start) begin
      cfg_views       <= ewa_lattice[AMV_LATTICE_N_LSB+:FIELD_W];
      cfg_step_a      <= ewa_lattice[AMV_LATTICE_A_LSB+:FIELD_W];
      cfg_step_b      <= ewa_lattice[AMV_LATTICE_A_LSB+FIELD_W+:FIELD_W];
      cfg_offset      <= ewa_lattice[AMV_LATTICE_A_LSB+2*FIELD_W+:FIELD_W];
      cfg_col_count   <= {1'b0, ewa_panel_w, 1'b0} + {2'b00, ewa_panel_w};
      cfg_col_max     <= {2'b00, ewa_panel_w, 1'b0} + {3'b000, ewa_panel_w} + 15'd63;
      cfg_row_count   <= ewa_panel_h;
      cfg_row_max     <= {1'b0, ewa_panel_h} + 13'd15;
      cfg_sigma_floor <= {ewa_sigma2_disp, 4'd0};
    end
  end

  // Rebuild lattice tables each frame
  wire                            lat_ready;
  wire [   AMV_LAT_INVERSE_W-1:0] lat_inverse;
  wire [  AMV_LAT_ROW_STEP_W-1:0] lat_row_step;
  wire [AMV_LAT_CANDIDATES_W-1:0] lat_candidates;

  amv_ewa_lattice u_lattice (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat_frame_start(ewa_frame_start),
      .lat_step_a     (ewa_lattice[AMV_LATTICE_A_LSB+:FIELD_W]),
      .lat_step_b     (ewa_lattice[AMV_LATTICE_A_LSB+FIELD_W+:FIELD_W]),
      .lat_views      (ewa_lattice[AMV_LATTICE_N_LSB+:FIELD_W]),
      .lat_ready      (lat_ready),
      .lat_inverse    (lat_inverse),
      .lat_row_step   (lat_row_step),
      .lat_candidates (lat_candidates)
  );

  // Stall on the output
  wire pipe_en;
  wire ras_take;
  wire set_en;

  assign pipe_en = ~ewa_out_valid | ewa_out_ready;
  assign set_en = pipe_en & ras_take;
  assign ewa_in_ready = set_en & lat_ready;

  // Set up each splat
  wire                         set_valid;
  wire                         set_token;
  wire [    AMV_PANEL_Y_W-1:0] set_token_row;
  wire                         set_kill;
  wire [    AMV_VIEW_ID_W-1:0] set_view;
  wire [      AMV_PIXEL_W-1:0] set_rgb;
  wire [    AMV_BOX_COL_W-1:0] set_col_low;
  wire [    AMV_BOX_ROW_W-1:0] set_row_low;
  wire [     AMV_BOX_RX_W-1:0] set_rx;
  wire [     AMV_BOX_RY_W-1:0] set_ry;
  wire [   AMV_BOX_FRAC_W-1:0] set_fx;
  wire [   AMV_BOX_FRAC_W-1:0] set_fy;
  wire [    AMV_VIEW_ID_W-1:0] set_view_low;
  wire [     AMV_COLOUR_W-1:0] set_colour_low;
  wire [ AMV_LANE_INDEX_W-1:0] set_rows_per_pass;
  wire [ AMV_LANE_TABLE_W-1:0] set_lane_row;
  wire [ AMV_LANE_TABLE_W-1:0] set_lane_cand;
  wire [      AMV_CONIC_W-1:0] set_ca;
  wire [AMV_CONIC_CROSS_W-1:0] set_cb;
  wire [      AMV_CONIC_W-1:0] set_cc;
  wire [       AMV_NORM_W-1:0] set_nf;

  amv_ewa_setup u_setup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .set_en               (set_en),
      .set_in_valid         (ewa_in_valid & ewa_in_ready),
      .set_in_data          (ewa_in_data),
      .cfg_views            (cfg_views),
      .cfg_step_a           (cfg_step_a),
      .cfg_step_b           (cfg_step_b),
      .cfg_offset           (cfg_offset),
      .cfg_col_max          (cfg_col_max),
      .cfg_row_max          (cfg_row_max),
      .cfg_sigma_floor      (cfg_sigma_floor),
      .cfg_candidates       (lat_candidates),
      .cfg_inverse          (lat_inverse),
      .cfg_row_step         (lat_row_step),
      .set_out_valid        (set_valid),
      .set_out_token        (set_token),
      .set_out_token_row    (set_token_row),
      .set_out_kill         (set_kill),
      .set_out_view         (set_view),
      .set_out_rgb          (set_rgb),
      .set_out_col_low      (set_col_low),
      .set_out_row_low      (set_row_low),
      .set_out_rx           (set_rx),
      .set_out_ry           (set_ry),
      .set_out_fx           (set_fx),
      .set_out_fy           (set_fy),
      .set_out_view_low     (set_view_low),
      .set_out_colour_low   (set_colour_low),
      .set_out_rows_per_pass(set_rows_per_pass),
      .set_out_lane_row     (set_lane_row),
      .set_out_lane_cand    (set_lane_cand),
      .set_out_ca           (set_ca),
      .set_out_cb           (set_cb),
      .set_out_cc           (set_cc),
      .set_out_nf           (set_nf)
  );

  // Rasterize the passes
  wire                          group_valid;
  wire                          group_token;
  wire [     AMV_PANEL_Y_W-1:0] group_token_row;
  wire [   AMV_GROUP_LANES-1:0] group_emit;
  wire [AMV_GROUP_WEIGHT_W-1:0] group_weight;
  wire [ AMV_GROUP_VALUE_W-1:0] group_value;
  wire [   AMV_GROUP_COL_W-1:0] group_col;
  wire [   AMV_GROUP_ROW_W-1:0] group_row;
  wire                          sum_valid;
  wire [ AMV_PASS_WEIGHT_W-1:0] sum_weight;

  amv_ewa_raster u_raster (
      .clk                (clk),
      .rst_n              (rst_n),
      .ras_en             (pipe_en),
      .ras_take           (ras_take),
      .cfg_views          (cfg_views),
      .cfg_inverse        (lat_inverse),
      .cfg_row_step       (lat_row_step),
      .cfg_col_count      (cfg_col_count),
      .cfg_row_count      (cfg_row_count),
      .set_valid          (set_valid),
      .set_token          (set_token),
      .set_token_row      (set_token_row),
      .set_kill           (set_kill),
      .set_view           (set_view),
      .set_rgb            (set_rgb),
      .set_col_low        (set_col_low),
      .set_row_low        (set_row_low),
      .set_rx             (set_rx),
      .set_ry             (set_ry),
      .set_fx             (set_fx),
      .set_fy             (set_fy),
      .set_view_low       (set_view_low),
      .set_colour_low     (set_colour_low),
      .set_rows_per_pass  (set_rows_per_pass),
      .set_lane_row       (set_lane_row),
      .set_lane_cand      (set_lane_cand),
      .set_ca             (set_ca),
      .set_cb             (set_cb),
      .set_cc             (set_cc),
      .set_nf             (set_nf),
      .ras_group_valid    (group_valid),
      .ras_group_token    (group_token),
      .ras_group_token_row(group_token_row),
      .ras_group_emit     (group_emit),
      .ras_group_weight   (group_weight),
      .ras_group_value    (group_value),
      .ras_group_col      (group_col),
      .ras_group_row      (group_row),
      .ras_sum_valid      (sum_valid),
      .ras_sum_weight     (sum_weight)
  );

  // Register groups, dropping empty passes
  reg [LANES*AMV_CONTRIB_W-1:0] group_data;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (group_emit[lane]) begin
        group_data[lane*AMV_CONTRIB_W+:AMV_CONTRIB_W] = {
          1'b0,
          {(AMV_VALUE_W - 23) {1'b0}},
          group_value[lane*23+:23],
          {(AMV_WEIGHT_W - 13) {1'b0}},
          group_weight[lane*13+:13],
          group_row[lane*12+:12],
          group_col[lane*16+:AMV_SUBPIX_X_W]
        };
      end else begin
        group_data[lane*AMV_CONTRIB_W+:AMV_CONTRIB_W] = {AMV_CONTRIB_W{1'b0}};
      end
    end
    if (group_token) begin
      group_data[0+:AMV_CONTRIB_W] = {
        1'b1, {(AMV_VALUE_W + AMV_WEIGHT_W) {1'b0}}, group_token_row, {AMV_SUBPIX_X_W{1'b0}}
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ewa_out_valid <= 1'b0;
    end else if (pipe_en) begin
      ewa_out_valid <= group_valid & (group_token | (|group_emit));
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      ewa_out_mask <= group_token ? {LANES{1'b0}} : group_emit;
      ewa_out_data <= group_data;
    end
  end

  // Count the emitted weight. The upper half takes the carry a cycle later to keep each add
  // within 24 bits.
  reg [  HALF_SUM_W:0] sum_low;
  reg [HALF_SUM_W-1:0] sum_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low        <= {(HALF_SUM_W + 1) {1'b0}};
      sum_high       <= {HALF_SUM_W{1'b0}};
      ewa_weight_sum <= {AMV_SUM_COUNTER_W{1'b0}};
    end else if (ewa_frame_start) begin
      sum_low        <= {(HALF_SUM_W + 1) {1'b0}};
      sum_high       <= {HALF_SUM_W{1'b0}};
      ewa_weight_sum <= {AMV_SUM_COUNTER_W{1'b0}};
    end else begin
      sum_low <= {1'b0, sum_low[HALF_SUM_W-1:0]} +
          (sum_valid ? {{(HALF_SUM_W - 17) {1'b0}}, sum_weight} : {(HALF_SUM_W + 1) {1'b0}});
      sum_high <= sum_high + {{(HALF_SUM_W - 1) {1'b0}}, sum_low[HALF_SUM_W]};
      ewa_weight_sum <= {
        sum_high + {{(HALF_SUM_W - 1) {1'b0}}, sum_low[HALF_SUM_W]}, sum_low[HALF_SUM_W-1:0]
      };
    end
  end

endmodule
