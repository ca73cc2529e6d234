// Render rasterizer and lane array
module amv_ewa_raster (
    clk,
    rst_n,
    ras_en,
    ras_take,
    cfg_views,
    cfg_inverse,
    cfg_row_step,
    cfg_col_count,
    cfg_row_count,
    set_valid,
    set_token,
    set_token_row,
    set_kill,
    set_view,
    set_rgb,
    set_col_low,
    set_row_low,
    set_rx,
    set_ry,
    set_fx,
    set_fy,
    set_view_low,
    set_colour_low,
    set_rows_per_pass,
    set_lane_row,
    set_lane_cand,
    set_ca,
    set_cb,
    set_cc,
    set_nf,
    ras_group_valid,
    ras_group_token,
    ras_group_token_row,
    ras_group_emit,
    ras_group_weight,
    ras_group_value,
    ras_group_col,
    ras_group_row,
    ras_sum_valid,
    ras_sum_weight
);

  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire ras_en;
  output wire ras_take;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_views;
  input wire [AMV_LAT_INVERSE_W-1:0] cfg_inverse;
  input wire [AMV_LAT_ROW_STEP_W-1:0] cfg_row_step;
  input wire [AMV_COL_COUNT_W-1:0] cfg_col_count;
  input wire [AMV_PANEL_Y_W-1:0] cfg_row_count;
  input wire set_valid;
  input wire set_token;
  input wire [AMV_PANEL_Y_W-1:0] set_token_row;
  input wire set_kill;
  input wire [AMV_VIEW_ID_W-1:0] set_view;
  input wire [AMV_PIXEL_W-1:0] set_rgb;
  input wire [AMV_BOX_COL_W-1:0] set_col_low;
  input wire [AMV_BOX_ROW_W-1:0] set_row_low;
  input wire [AMV_BOX_RX_W-1:0] set_rx;
  input wire [AMV_BOX_RY_W-1:0] set_ry;
  input wire [AMV_BOX_FRAC_W-1:0] set_fx;
  input wire [AMV_BOX_FRAC_W-1:0] set_fy;
  input wire [AMV_VIEW_ID_W-1:0] set_view_low;
  input wire [AMV_COLOUR_W-1:0] set_colour_low;
  input wire [AMV_LANE_INDEX_W-1:0] set_rows_per_pass;
  input wire [AMV_LANE_TABLE_W-1:0] set_lane_row;
  input wire [AMV_LANE_TABLE_W-1:0] set_lane_cand;
  input wire [AMV_CONIC_W-1:0] set_ca;
  input wire [AMV_CONIC_CROSS_W-1:0] set_cb;
  input wire [AMV_CONIC_W-1:0] set_cc;
  input wire [AMV_NORM_W-1:0] set_nf;
  output wire ras_group_valid;
  output wire ras_group_token;
  output wire [AMV_PANEL_Y_W-1:0] ras_group_token_row;
  output wire [AMV_GROUP_LANES-1:0] ras_group_emit;
  output wire [AMV_GROUP_WEIGHT_W-1:0] ras_group_weight;
  output wire [AMV_GROUP_VALUE_W-1:0] ras_group_value;
  output wire [AMV_GROUP_COL_W-1:0] ras_group_col;
  output wire [AMV_GROUP_ROW_W-1:0] ras_group_row;
  output wire ras_sum_valid;
  output wire [AMV_PASS_WEIGHT_W-1:0] ras_sum_weight;

  localparam integer LANES = AMV_GROUP_LANES;
  localparam integer LAST = 23;

  // Hold the splat for its passes
  reg                          head_valid;
  reg                          head_token;
  reg  [    AMV_PANEL_Y_W-1:0] head_token_row;
  reg                          head_kill;
  reg  [    AMV_VIEW_ID_W-1:0] head_view;
  reg  [      AMV_PIXEL_W-1:0] head_rgb;
  reg  [    AMV_BOX_COL_W-1:0] head_col_low;
  reg  [    AMV_BOX_ROW_W-1:0] head_row_low;
  reg  [     AMV_BOX_RX_W-1:0] head_rx;
  reg  [     AMV_BOX_RY_W-1:0] head_ry;
  reg  [   AMV_BOX_FRAC_W-1:0] head_fx;
  reg  [   AMV_BOX_FRAC_W-1:0] head_fy;
  reg  [    AMV_VIEW_ID_W-1:0] head_view_low;
  reg  [     AMV_COLOUR_W-1:0] head_colour_low;
  reg  [ AMV_LANE_INDEX_W-1:0] head_rows_per_pass;
  reg  [ AMV_LANE_TABLE_W-1:0] head_lane_row;
  reg  [ AMV_LANE_TABLE_W-1:0] head_lane_cand;
  reg  [      AMV_CONIC_W-1:0] head_ca;
  reg  [AMV_CONIC_CROSS_W-1:0] head_cb;
  reg  [      AMV_CONIC_W-1:0] head_cc;
  reg  [       AMV_NORM_W-1:0] head_nf;
  reg  [ AMV_LANE_INDEX_W-1:0] row_base;

  wire [                  5:0] next_base;
  wire                         head_last;

  assign next_base = {1'b0, row_base} + {1'b0, head_rows_per_pass};
  assign head_last = head_kill | head_token | (next_base > {2'b00, head_ry, 1'b0});
  assign ras_take  = ~head_valid | head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      row_base   <= 5'd0;
    end else if (ras_en) begin
      if (ras_take) begin
        head_valid <= set_valid;
        row_base   <= 5'd0;
      end else begin
        row_base <= next_base[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (ras_en && ras_take) begin
      head_token         <= set_token;
      head_token_row     <= set_token_row;
      head_kill          <= set_kill;
      head_view          <= set_view;
      head_rgb           <= set_rgb;
      head_col_low       <= set_col_low;
      head_row_low       <= set_row_low;
      head_rx            <= set_rx;
      head_ry            <= set_ry;
      head_fx            <= set_fx;
      head_fy            <= set_fy;
      head_view_low      <= set_view_low;
      head_colour_low    <= set_colour_low;
      head_rows_per_pass <= set_rows_per_pass;
      head_lane_row      <= set_lane_row;
      head_lane_cand     <= set_lane_cand;
      head_ca            <= set_ca;
      head_cb            <= set_cb;
      head_cc            <= set_cc;
      head_nf            <= set_nf;
    end
  end

  // Issue one pass to the lanes
  reg                             valid_r1;
  reg                             token_r1;
  reg     [    AMV_PANEL_Y_W-1:0] token_row_r1;
  reg     [          LANES*6-1:0] lane_rr_r1;
  reg     [          LANES*5-1:0] lane_cand_r1;
  reg     [            LANES-1:0] lane_ok_r1;
  reg     [    AMV_VIEW_ID_W-1:0] view_r1;
  reg     [      AMV_PIXEL_W-1:0] rgb_r1;
  reg     [    AMV_BOX_COL_W-1:0] col_low_r1;
  reg     [    AMV_BOX_ROW_W-1:0] row_low_r1;
  reg     [     AMV_BOX_RX_W-1:0] rx_r1;
  reg     [     AMV_BOX_RY_W-1:0] ry_r1;
  reg     [   AMV_BOX_FRAC_W-1:0] fx_r1;
  reg     [   AMV_BOX_FRAC_W-1:0] fy_r1;
  reg     [    AMV_VIEW_ID_W-1:0] view_low_r1;
  reg     [     AMV_COLOUR_W-1:0] colour_low_r1;
  reg     [      AMV_CONIC_W-1:0] ca_r1;
  reg     [AMV_CONIC_CROSS_W-1:0] cb_r1;
  reg     [      AMV_CONIC_W-1:0] cc_r1;
  reg     [       AMV_NORM_W-1:0] nf_r1;
  integer                         lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
    end else if (ras_en) begin
      valid_r1 <= head_valid;
    end
  end

  always @(posedge clk) begin
    if (ras_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_rr_r1[lane*6+:6] <= {1'b0, row_base} + {1'b0, head_lane_row[lane*5+:5]};
        lane_ok_r1[lane] <= ~head_kill & ~head_token & (head_lane_row[lane*5+:5] < head_rows_per_pass);
      end
      lane_cand_r1  <= head_lane_cand;
      token_r1      <= head_token;
      token_row_r1  <= head_token_row;
      view_r1       <= head_view;
      rgb_r1        <= head_rgb;
      col_low_r1    <= head_col_low;
      row_low_r1    <= head_row_low;
      rx_r1         <= head_rx;
      ry_r1         <= head_ry;
      fx_r1         <= head_fx;
      fy_r1         <= head_fy;
      view_low_r1   <= head_view_low;
      colour_low_r1 <= head_colour_low;
      ca_r1         <= head_ca;
      cb_r1         <= head_cb;
      cc_r1         <= head_cc;
      nf_r1         <= head_nf;
    end
  end

  // Delay splat fields to their stage
  wire [AMV_VIEW_ID_W-1:0] view_r2;
  wire [AMV_BOX_COL_W-1:0] col_low_r4;
  wire [AMV_BOX_RX_W-1:0] rx_r4;
  wire [AMV_COLOUR_W-1:0] colour_low_r4;
  wire [AMV_BOX_FRAC_W-1:0] fx_r5;
  wire [AMV_CONIC_W-1:0] ca_r9;
  wire [AMV_CONIC_CROSS_W-1:0] cb_r9;
  wire [AMV_CONIC_W-1:0] cc_r9;
  wire [AMV_NORM_W-1:0] nf_r16;
  wire [AMV_PIXEL_W-1:0] rgb_r19;

  amv_render_delay #(
      .WIDTH(4),
      .DEPTH(1)
  ) u_delay_view (
      .clk(clk),
      .en (ras_en),
      .d  (view_r1),
      .q  (view_r2)
  );

  amv_render_delay #(
      .WIDTH(16 + 5 + 2),
      .DEPTH(3)
  ) u_delay_col (
      .clk(clk),
      .en (ras_en),
      .d  ({col_low_r1, rx_r1, colour_low_r1}),
      .q  ({col_low_r4, rx_r4, colour_low_r4})
  );

  amv_render_delay #(
      .WIDTH(6),
      .DEPTH(4)
  ) u_delay_fx (
      .clk(clk),
      .en (ras_en),
      .d  (fx_r1),
      .q  (fx_r5)
  );

  amv_render_delay #(
      .WIDTH(20 + 21 + 20),
      .DEPTH(8)
  ) u_delay_conic (
      .clk(clk),
      .en (ras_en),
      .d  ({ca_r1, cb_r1, cc_r1}),
      .q  ({ca_r9, cb_r9, cc_r9})
  );

  amv_render_delay #(
      .WIDTH(16),
      .DEPTH(15)
  ) u_delay_nf (
      .clk(clk),
      .en (ras_en),
      .d  (nf_r1),
      .q  (nf_r16)
  );

  amv_render_delay #(
      .WIDTH(30),
      .DEPTH(18)
  ) u_delay_rgb (
      .clk(clk),
      .en (ras_en),
      .d  (rgb_r1),
      .q  (rgb_r19)
  );

  // Evaluate every lane
  wire [LANES*13-1:0] weight_r20;
  wire [   LANES-1:0] emit_r20;
  wire [   LANES-1:0] emit_r23;
  wire [LANES*13-1:0] weight_r23;
  wire [LANES*23-1:0] value_r23;
  wire [ LANES*8-1:0] off_r22;
  wire [ LANES*6-1:0] rr_r22;

  genvar gen_lane;
  generate
    for (gen_lane = 0; gen_lane < LANES; gen_lane = gen_lane + 1) begin : g_lane
      amv_ewa_lane u_lane (
          .clk            (clk),
          .en             (ras_en),
          .cfg_views      (cfg_views),
          .cfg_inverse    (cfg_inverse),
          .cfg_row_step   (cfg_row_step),
          .cfg_col_count  (cfg_col_count),
          .cfg_row_count  (cfg_row_count),
          .lane_rr_r1     (lane_rr_r1[gen_lane*6+:6]),
          .lane_cand_r1   (lane_cand_r1[gen_lane*5+:5]),
          .lane_ok_r1     (lane_ok_r1[gen_lane]),
          .view_low_r1    (view_low_r1),
          .two_ry_r1      ({ry_r1, 1'b0}),
          .ry_r1          (ry_r1),
          .fy_r1          (fy_r1),
          .row_low_r1     (row_low_r1),
          .view_r2        (view_r2),
          .col_low_r4     (col_low_r4),
          .rx_r4          (rx_r4),
          .colour_low_r4  (colour_low_r4),
          .fx_r5          (fx_r5),
          .ca_r9          (ca_r9),
          .cb_r9          (cb_r9),
          .cc_r9          (cc_r9),
          .nf_r16         (nf_r16),
          .rgb_r19        (rgb_r19),
          .lane_weight_r20(weight_r20[gen_lane*13+:13]),
          .lane_emit_r20  (emit_r20[gen_lane]),
          .lane_emit_r23  (emit_r23[gen_lane]),
          .lane_weight_r23(weight_r23[gen_lane*13+:13]),
          .lane_value_r23 (value_r23[gen_lane*23+:23]),
          .lane_off_r22   (off_r22[gen_lane*8+:8]),
          .lane_rr_r22    (rr_r22[gen_lane*6+:6])
      );
    end
  endgenerate

  // Carry pass flags beside the lanes
  reg  [           LAST:2] valid_pipe;
  wire                     token_r23;
  wire [AMV_PANEL_Y_W-1:0] token_row_r23;
  wire [AMV_BOX_COL_W-1:0] col_low_r22;
  wire [             11:0] row_low_r22;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LAST - 1) {1'b0}};
    end else if (ras_en) begin
      valid_pipe <= {valid_pipe[LAST-1:2], valid_r1};
    end
  end

  amv_render_delay #(
      .WIDTH(1 + 12),
      .DEPTH(LAST - 1)
  ) u_delay_pass (
      .clk(clk),
      .en (ras_en),
      .d  ({token_r1, token_row_r1}),
      .q  ({token_r23, token_row_r23})
  );

  // Carry the box origin to stage 22, where the lane offsets arrive. Rows of the panel fit 12 bits,
  // so the top of the origin row is dropped.
  amv_render_delay #(
      .WIDTH(16 + 12),
      .DEPTH(LAST - 2)
  ) u_delay_origin (
      .clk(clk),
      .en (ras_en),
      .d  ({col_low_r1, row_low_r1[11:0]}),
      .q  ({col_low_r22, row_low_r22})
  );

  // Place every lane subpixel
  reg [LANES*16-1:0] col_r23;
  reg [LANES*12-1:0] row_r23;

  always @(posedge clk) begin
    if (ras_en) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        col_r23[lane*16+:16] <= col_low_r22 + {8'd0, off_r22[lane*8+:8]};
        row_r23[lane*12+:12] <= row_low_r22 + {6'd0, rr_r22[lane*6+:6]};
      end
    end
  end

  assign ras_group_valid = valid_pipe[LAST];
  assign ras_group_token = token_r23;
  assign ras_group_token_row = token_row_r23;
  assign ras_group_emit = emit_r23;
  assign ras_group_weight = weight_r23;
  assign ras_group_value = value_r23;
  assign ras_group_col = col_r23;
  assign ras_group_row = row_r23;

  // Sum the emitted weight per pass
  reg     [       LANES/6*16-1:0] part_sum_r21;
  reg     [AMV_PASS_WEIGHT_W-1:0] pass_sum_r22;
  reg                             sum_valid_r21;
  reg                             sum_valid_r22;
  reg     [                 15:0] part;
  reg     [       LANES/6*16-1:0] part_sum;
  integer                         group;
  integer                         member;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_r21 <= 1'b0;
      sum_valid_r22 <= 1'b0;
    end else if (ras_en) begin
      sum_valid_r21 <= valid_pipe[20];
      sum_valid_r22 <= sum_valid_r21;
    end
  end

  always @(*) begin
    for (group = 0; group < LANES / 6; group = group + 1) begin
      part = 16'd0;
      for (member = 0; member < 6; member = member + 1) begin
        if (emit_r20[group*6+member]) begin
          part = part + {3'd0, weight_r20[(group*6+member)*13+:13]};
        end
      end
      part_sum[group*16+:16] = part;
    end
  end

  always @(posedge clk) begin
    if (ras_en) begin
      part_sum_r21 <= part_sum;
      pass_sum_r22 <= {2'b00, part_sum_r21[0+:16]} + {2'b00, part_sum_r21[16+:16]}
                    + {2'b00, part_sum_r21[32+:16]} + {2'b00, part_sum_r21[48+:16]};
    end
  end

  assign ras_sum_valid  = sum_valid_r22 & ras_en;
  assign ras_sum_weight = pass_sum_r22;

endmodule
