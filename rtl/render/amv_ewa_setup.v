// Render splat setup
module amv_ewa_setup (
    clk,
    rst_n,
    set_en,
    set_in_valid,
    set_in_data,
    cfg_views,
    cfg_step_a,
    cfg_step_b,
    cfg_offset,
    cfg_col_max,
    cfg_row_max,
    cfg_sigma_floor,
    cfg_candidates,
    cfg_inverse,
    cfg_row_step,
    set_out_valid,
    set_out_token,
    set_out_token_row,
    set_out_kill,
    set_out_view,
    set_out_rgb,
    set_out_col_low,
    set_out_row_low,
    set_out_rx,
    set_out_ry,
    set_out_fx,
    set_out_fy,
    set_out_view_low,
    set_out_colour_low,
    set_out_rows_per_pass,
    set_out_lane_row,
    set_out_lane_cand,
    set_out_ca,
    set_out_cb,
    set_out_cc,
    set_out_nf
);

  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire set_en;
  input wire set_in_valid;
  input wire [AMV_SPLAT_W-1:0] set_in_data;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_views;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_step_a;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_step_b;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_offset;
  input wire [AMV_COL_MAX_W-1:0] cfg_col_max;
  input wire [AMV_ROW_MAX_W-1:0] cfg_row_max;
  input wire [AMV_SIGMA_FLOOR_W-1:0] cfg_sigma_floor;
  input wire [AMV_LAT_CANDIDATES_W-1:0] cfg_candidates;
  input wire [AMV_LAT_INVERSE_W-1:0] cfg_inverse;
  input wire [AMV_LAT_ROW_STEP_W-1:0] cfg_row_step;
  output wire set_out_valid;
  output wire set_out_token;
  output wire [AMV_PANEL_Y_W-1:0] set_out_token_row;
  output wire set_out_kill;
  output wire [AMV_VIEW_ID_W-1:0] set_out_view;
  output wire [AMV_PIXEL_W-1:0] set_out_rgb;
  output wire [AMV_BOX_COL_W-1:0] set_out_col_low;
  output wire [AMV_BOX_ROW_W-1:0] set_out_row_low;
  output wire [AMV_BOX_RX_W-1:0] set_out_rx;
  output wire [AMV_BOX_RY_W-1:0] set_out_ry;
  output wire [AMV_BOX_FRAC_W-1:0] set_out_fx;
  output wire [AMV_BOX_FRAC_W-1:0] set_out_fy;
  output wire [AMV_VIEW_ID_W-1:0] set_out_view_low;
  output wire [AMV_COLOUR_W-1:0] set_out_colour_low;
  output reg [AMV_LANE_INDEX_W-1:0] set_out_rows_per_pass;
  output reg [AMV_LANE_TABLE_W-1:0] set_out_lane_row;
  output reg [AMV_LANE_TABLE_W-1:0] set_out_lane_cand;
  output reg [AMV_CONIC_W-1:0] set_out_ca;
  output reg [AMV_CONIC_CROSS_W-1:0] set_out_cb;
  output reg [AMV_CONIC_W-1:0] set_out_cc;
  output reg [AMV_NORM_W-1:0] set_out_nf;

  localparam integer LANES = AMV_GROUP_LANES;
  localparam integer LAST = 26;
  localparam integer JAC_W = AMV_JAC_W;
  localparam integer POS_W = AMV_POS_W;
  localparam integer COL_W = 16;
  localparam integer ROW_W = 15;
  localparam integer COV_W = 20;
  localparam integer OFF_W = 19;
  localparam integer DET_W = 42;
  localparam integer VALUE_W = 41;
  localparam integer RECIP_W = AMV_INTERP_VALUE_W;
  localparam integer RX_MAX = 23;
  localparam integer RY_MAX = 7;
  localparam integer BOX_ROWS = 2 * RY_MAX + 1;
  localparam integer SPAN_W = 9;
  localparam integer SLACK_W = 6;
  localparam [4:0] LANE_UNUSED = 5'd31;
  localparam integer SIGMA_I2 = 623;
  localparam integer CONIC_MAX = (1 << 20) - 1;
  localparam integer NORM_MAX = 65535;
  localparam integer CANDIDATE_TABLE_W = 32 * AMV_LANE_INDEX_W;
  localparam integer INVERSE_TABLE_W = 16 * AMV_LATTICE_ENTRY_W;

  // Bias residue inputs by 2520 to keep them positive. It is a multiple of every view count
  // from 1 to 9, so no residue changes.
  localparam integer RESIDUE_BIAS = 2520;

  // Append five bits to a remainder
  function automatic [3:0] residue_step;
    input [3:0] remainder;
    input [4:0] bits;
    input [3:0] modulus;
    reg [4:0] partial;
    integer bit_index;
    begin
      partial = {1'b0, remainder};
      for (bit_index = 4; bit_index >= 0; bit_index = bit_index - 1) begin
        partial = {partial[3:0], bits[bit_index]};
        if (partial >= {1'b0, modulus}) begin
          partial = partial - {1'b0, modulus};
        end
      end
      residue_step = partial[3:0];
    end
  endfunction

  // Fit candidate rows into the lanes
  function automatic [4:0] rows_per_pass;
    input [4:0] cands;
    begin
      if (cands <= 5'd1) rows_per_pass = 5'd24;
      else if (cands == 5'd2) rows_per_pass = 5'd12;
      else if (cands == 5'd3) rows_per_pass = 5'd8;
      else if (cands == 5'd4) rows_per_pass = 5'd6;
      else if (cands <= 5'd6) rows_per_pass = 5'd4;
      else if (cands <= 5'd8) rows_per_pass = 5'd3;
      else if (cands <= 5'd12) rows_per_pass = 5'd2;
      else rows_per_pass = 5'd1;
    end
  endfunction

  // Register the job
  reg             valid_s1;
  reg [POS_W-1:0] x_s1;
  reg [POS_W-1:0] y_s1;
  reg [JAC_W-1:0] j00_s1;
  reg [JAC_W-1:0] j01_s1;
  reg [JAC_W-1:0] j10_s1;
  reg [JAC_W-1:0] j11_s1;
  reg [     29:0] rgb_s1;
  reg [      3:0] view_s1;
  reg             token_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (set_en) begin
      valid_s1 <= set_in_valid;
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      x_s1     <= set_in_data[AMV_SPLAT_X_LSB+:POS_W];
      y_s1     <= set_in_data[AMV_SPLAT_Y_LSB+:POS_W];
      j00_s1   <= set_in_data[AMV_SPLAT_J00_LSB+:JAC_W];
      j01_s1   <= set_in_data[AMV_SPLAT_J01_LSB+:JAC_W];
      j10_s1   <= set_in_data[AMV_SPLAT_J10_LSB+:JAC_W];
      j11_s1   <= set_in_data[AMV_SPLAT_J11_LSB+:JAC_W];
      rgb_s1   <= set_in_data[AMV_SPLAT_RGB_LSB+:30];
      view_s1  <= set_in_data[AMV_SPLAT_VIEW_LSB+:4];
      token_s1 <= set_in_data[AMV_SPLAT_EOR_BIT];
    end
  end

  // Find the nearest column and row
  wire [POS_W+1:0] col_sum;
  wire [  POS_W:0] row_sum;
  reg  [COL_W-1:0] kc_s2;
  reg  [ROW_W-1:0] lc_s2;
  reg  [      5:0] fx_s2;
  reg  [      5:0] fy_s2;
  reg              view_kill_s2;

  assign col_sum = {{2{x_s1[POS_W-1]}}, x_s1} + {x_s1[POS_W-1], x_s1, 1'b0} + 22'd96;
  assign row_sum = {y_s1[POS_W-1], y_s1} + 21'd32;

  always @(posedge clk) begin
    if (set_en) begin
      kc_s2        <= col_sum[POS_W+1:6];
      fx_s2        <= {~col_sum[5], col_sum[4:0]};
      lc_s2        <= row_sum[POS_W:6];
      fy_s2        <= {~row_sum[5], row_sum[4:0]};
      view_kill_s2 <= (view_s1 >= cfg_views) | token_s1;
    end
  end

  // Multiply the Jacobian terms
  wire [2*JAC_W-1:0] j00_j00_s4;
  wire [2*JAC_W-1:0] j01_j01_s4;
  wire [2*JAC_W-1:0] j10_j10_s4;
  wire [2*JAC_W-1:0] j11_j11_s4;
  wire [2*JAC_W-1:0] j00_j10_s4;
  wire [2*JAC_W-1:0] j01_j11_s4;
  wire [2*JAC_W-1:0] j00_j11_s4;
  wire [2*JAC_W-1:0] j01_j10_s4;

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j00_j00 (
      .clk    (clk),
      .en     (set_en),
      .a      (j00_s1),
      .b      (j00_s1),
      .product(j00_j00_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j01_j01 (
      .clk    (clk),
      .en     (set_en),
      .a      (j01_s1),
      .b      (j01_s1),
      .product(j01_j01_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j10_j10 (
      .clk    (clk),
      .en     (set_en),
      .a      (j10_s1),
      .b      (j10_s1),
      .product(j10_j10_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j11_j11 (
      .clk    (clk),
      .en     (set_en),
      .a      (j11_s1),
      .b      (j11_s1),
      .product(j11_j11_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j00_j10 (
      .clk    (clk),
      .en     (set_en),
      .a      (j00_s1),
      .b      (j10_s1),
      .product(j00_j10_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j01_j11 (
      .clk    (clk),
      .en     (set_en),
      .a      (j01_s1),
      .b      (j11_s1),
      .product(j01_j11_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j00_j11 (
      .clk    (clk),
      .en     (set_en),
      .a      (j00_s1),
      .b      (j11_s1),
      .product(j00_j11_s4)
  );

  amv_ewa_mul #(
      .A_W(JAC_W),
      .B_W(JAC_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_j01_j10 (
      .clk    (clk),
      .en     (set_en),
      .a      (j01_s1),
      .b      (j10_s1),
      .product(j01_j10_s4)
  );

  // Drop splats off the panel or lattice
  reg kill_s3;

  always @(posedge clk) begin
    if (set_en) begin
      kill_s3 <= view_kill_s2 | ($signed(kc_s2) < -64) |
          ($signed(kc_s2) > $signed({1'b0, cfg_col_max})) | ($signed(lc_s2) < -16) |
          ($signed(lc_s2) > $signed({2'b00, cfg_row_max}));
    end
  end

  // Sum moments and the determinant
  reg [2*JAC_W-1:0] p00_s5;
  reg [2*JAC_W-1:0] p11_s5;
  reg [  2*JAC_W:0] p01_s5;
  reg [  2*JAC_W:0] jdet_s5;

  always @(posedge clk) begin
    if (set_en) begin
      p00_s5  <= j00_j00_s4 + j01_j01_s4;
      p11_s5  <= j10_j10_s4 + j11_j11_s4;
      p01_s5  <= {j00_j10_s4[2*JAC_W-1], j00_j10_s4} + {j01_j11_s4[2*JAC_W-1], j01_j11_s4};
      jdet_s5 <= {j00_j11_s4[2*JAC_W-1], j00_j11_s4} - {j01_j10_s4[2*JAC_W-1], j01_j10_s4};
    end
  end

  // Scale by the interpolation variance
  // The covariances are the products shifted down by 24
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2*JAC_W+9:0] c00_prod_s8;
  wire [ 2*JAC_W+9:0] c11_prod_s8;
  wire [2*JAC_W+10:0] c01_prod_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ 2*JAC_W-1:0] jdet_abs_s6;

  amv_ewa_mul #(
      .A_W(2 * JAC_W),
      .B_W(10)
  ) u_mul_c00 (
      .clk    (clk),
      .en     (set_en),
      .a      (p00_s5),
      .b      (SIGMA_I2[9:0]),
      .product(c00_prod_s8)
  );

  amv_ewa_mul #(
      .A_W(2 * JAC_W),
      .B_W(10)
  ) u_mul_c11 (
      .clk    (clk),
      .en     (set_en),
      .a      (p11_s5),
      .b      (SIGMA_I2[9:0]),
      .product(c11_prod_s8)
  );

  amv_ewa_mul #(
      .A_W(2 * JAC_W + 1),
      .B_W(10),
      .A_SIGNED(1)
  ) u_mul_c01 (
      .clk    (clk),
      .en     (set_en),
      .a      (p01_s5),
      .b      (SIGMA_I2[9:0]),
      .product(c01_prod_s8)
  );

  always @(posedge clk) begin
    if (set_en) begin
      jdet_abs_s6 <= jdet_s5[2*JAC_W] ? 32'd0 - jdet_s5[2*JAC_W-1:0] : jdet_s5[2*JAC_W-1:0];
    end
  end

  // Raise the diagonal to SIGMA2_DISP
  wire [     17:0] c00_s8;
  wire [     17:0] c11_s8;
  wire [OFF_W-1:0] c01_s8;
  reg  [COV_W-1:0] s00_s9;
  reg  [COV_W-1:0] s11_s9;
  reg  [OFF_W-1:0] s01_s9;

  assign c00_s8 = c00_prod_s8[41:24];
  assign c11_s8 = c11_prod_s8[41:24];
  assign c01_s8 = c01_prod_s8[42:24];

  always @(posedge clk) begin
    if (set_en) begin
      s00_s9 <= ({2'b00, c00_s8} > cfg_sigma_floor) ? {2'b00, c00_s8} : cfg_sigma_floor;
      s11_s9 <= ({2'b00, c11_s8} > cfg_sigma_floor) ? {2'b00, c11_s8} : cfg_sigma_floor;
      s01_s9 <= c01_s8;
    end
  end

  // Size the box
  reg     [RX_MAX-1:0] rx_hit;
  reg     [RY_MAX-1:0] ry_hit;
  reg     [       4:0] rx_s10;
  reg     [       2:0] ry_s10;
  reg     [      23:0] s00_x9_s10;
  reg     [      21:0] s01_xm6_s10;
  integer              radius;

  genvar gen_radius;
  generate
    for (gen_radius = 1; gen_radius <= RX_MAX; gen_radius = gen_radius + 1) begin : g_rx
      localparam integer LIMIT = ((2 * gen_radius - 1) * (2 * gen_radius - 1) * 4096) / 324;
      always @(*) begin
        rx_hit[gen_radius-1] = ({12'd0, s00_s9} > LIMIT);
      end
    end
    for (gen_radius = 1; gen_radius <= RY_MAX; gen_radius = gen_radius + 1) begin : g_ry
      localparam integer LIMIT = ((2 * gen_radius - 1) * (2 * gen_radius - 1) * 4096) / 36;
      always @(*) begin
        ry_hit[gen_radius-1] = ({12'd0, s11_s9} > LIMIT);
      end
    end
  endgenerate

  reg [4:0] rx_count;
  reg [2:0] ry_count;

  always @(*) begin
    rx_count = 5'd0;
    for (radius = 0; radius < RX_MAX; radius = radius + 1) begin
      rx_count = rx_count + {4'd0, rx_hit[radius]};
    end
    ry_count = 3'd0;
    for (radius = 0; radius < RY_MAX; radius = radius + 1) begin
      ry_count = ry_count + {2'd0, ry_hit[radius]};
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      rx_s10 <= rx_count;
      ry_s10 <= ry_count;
      s00_x9_s10 <= {1'b0, s00_s9, 3'd0} + {4'd0, s00_s9};
      s01_xm6_s10 <= 22'd0 - {{2{s01_s9[OFF_W-1]}}, s01_s9, 1'b0} - {s01_s9[OFF_W-1], s01_s9, 2'b00};
    end
  end

  // Multiply the determinant terms
  wire [2*COV_W-1:0] s00_s11_s12;
  wire [2*OFF_W-1:0] s01_s01_s12;

  amv_ewa_mul #(
      .A_W(COV_W),
      .B_W(COV_W)
  ) u_mul_s00_s11 (
      .clk    (clk),
      .en     (set_en),
      .a      (s00_s9),
      .b      (s11_s9),
      .product(s00_s11_s12)
  );

  amv_ewa_mul #(
      .A_W(OFF_W),
      .B_W(OFF_W),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_s01_s01 (
      .clk    (clk),
      .en     (set_en),
      .a      (s01_s9),
      .b      (s01_s9),
      .product(s01_s01_s12)
  );

  // Find the box origin
  wire [            COL_W-1:0] kc_s10;
  wire [            ROW_W-1:0] lc_s10;
  reg  [            COL_W-1:0] col_low_s11;
  reg  [            ROW_W-1:0] row_low_s11;
  reg  [                  4:0] cands_s11;
  reg  [                  4:0] rx_s11;
  wire [CANDIDATE_TABLE_W-1:0] candidate_table;

  // Pad the candidate counts to every box radius so that no read passes their end
  assign candidate_table = {{(CANDIDATE_TABLE_W - AMV_LAT_CANDIDATES_W) {1'b0}}, cfg_candidates};

  amv_render_delay #(
      .WIDTH(COL_W + ROW_W),
      .DEPTH(8)
  ) u_delay_centre (
      .clk(clk),
      .en (set_en),
      .d  ({kc_s2, lc_s2}),
      .q  ({kc_s10, lc_s10})
  );

  always @(posedge clk) begin
    if (set_en) begin
      col_low_s11 <= kc_s10 - {11'd0, rx_s10};
      row_low_s11 <= lc_s10 - {12'd0, ry_s10};
      cands_s11   <= candidate_table[rx_s10*5+:5];
      rx_s11      <= rx_s10;
    end
  end

  // Form the lattice sum
  reg [14:0] col_bias_s12;
  reg [13:0] row_bias_s12;
  reg [18:0] col_term_s13;
  reg [17:0] row_term_s13;
  reg [14:0] col_bias_s13;
  reg [19:0] lattice_sum_s14;
  reg [14:0] col_bias_s14;

  always @(posedge clk) begin
    if (set_en) begin
      col_bias_s12    <= col_low_s11[14:0] + RESIDUE_BIAS[14:0];
      row_bias_s12    <= row_low_s11[13:0] + RESIDUE_BIAS[13:0];
      col_term_s13    <= cfg_step_a * col_bias_s12;
      row_term_s13    <= cfg_step_b * row_bias_s12;
      col_bias_s13    <= col_bias_s12;
      lattice_sum_s14 <= {1'b0, col_term_s13} + {2'b00, row_term_s13} + {16'd0, cfg_offset};
      col_bias_s14    <= col_bias_s13;
    end
  end

  // Subtract in halves, at least one
  // Bit 21 of the lower difference is its borrow, and bit 22 repeats it
  /* verilator lint_off UNUSEDSIGNAL */
  reg [       22:0] det_low_s13;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       20:0] det_a_high_s13;
  reg [       20:0] det_b_high_s13;
  reg [  DET_W-1:0] det_raw_s14;
  reg [VALUE_W-1:0] det_s15;

  always @(posedge clk) begin
    if (set_en) begin
      det_low_s13 <= {2'b00, s00_s11_s12[20:0]} - {2'b00, s01_s01_s12[20:0]};
      det_a_high_s13 <= {2'b00, s00_s11_s12[2*COV_W-1:21]};
      det_b_high_s13 <= {{4{1'b0}}, s01_s01_s12[2*OFF_W-1:21]};
      det_raw_s14 <= {
        det_a_high_s13 - det_b_high_s13 - {20'd0, det_low_s13[21]}, det_low_s13[20:0]
      };
      det_s15        <= (det_raw_s14[DET_W-1] || det_raw_s14 == {DET_W{1'b0}}) ?
                        {{(VALUE_W - 1) {1'b0}}, 1'b1} : det_raw_s14[VALUE_W-1:0];
    end
  end

  // Reduce the origin view and colour
  reg [ 3:0] view_rem_s15;
  reg [ 3:0] view_rem_s16;
  reg [ 3:0] view_rem_s17;
  reg [ 3:0] view_low_s18;
  reg [ 3:0] colour_rem_s15;
  reg [ 3:0] colour_rem_s16;

  // A remainder by three fits the low two bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ 3:0] colour_low_s17;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [14:0] lattice_low_s15;
  reg [ 9:0] lattice_low_s16;
  reg [ 4:0] lattice_low_s17;
  reg [ 9:0] col_rest_s15;
  reg [ 4:0] col_rest_s16;

  always @(posedge clk) begin
    if (set_en) begin
      view_rem_s15    <= residue_step(4'd0, lattice_sum_s14[19:15], cfg_views);
      lattice_low_s15 <= lattice_sum_s14[14:0];
      view_rem_s16    <= residue_step(view_rem_s15, lattice_low_s15[14:10], cfg_views);
      lattice_low_s16 <= lattice_low_s15[9:0];
      view_rem_s17    <= residue_step(view_rem_s16, lattice_low_s16[9:5], cfg_views);
      lattice_low_s17 <= lattice_low_s16[4:0];
      view_low_s18    <= residue_step(view_rem_s17, lattice_low_s17, cfg_views);
      colour_rem_s15  <= residue_step(4'd0, col_bias_s14[14:10], 4'd3);
      col_rest_s15    <= col_bias_s14[9:0];
      colour_rem_s16  <= residue_step(colour_rem_s15, col_rest_s15[9:5], 4'd3);
      col_rest_s16    <= col_rest_s15[4:0];
      colour_low_s17  <= residue_step(colour_rem_s16, col_rest_s16, 4'd3);
    end
  end

  // Invert the determinant by table
  wire [RECIP_W-1:0] rinv_s21;
  wire [RECIP_W-1:0] rsq_s21;
  wire [        5:0] det_msb_s21;

  amv_render_interp #(
      .VALUE_W(VALUE_W),
      .MSB_W  (6)
  ) u_recip (
      .clk    (clk),
      .en     (set_en),
      .rsqrt  (1'b0),
      .value  (det_s15),
      .result (rinv_s21),
      .msb_out(det_msb_s21)
  );

  amv_render_interp #(
      .VALUE_W(VALUE_W),
      .MSB_W  (6)
  ) u_rsqrt (
      .clk    (clk),
      .en     (set_en),
      .rsqrt  (1'b1),
      .value  (det_s15),
      .result (rsq_s21),
      .msb_out()
  );

  // Multiply the conic and normalization
  wire [        COV_W-1:0] s11_s21;
  wire [             23:0] s00_x9_s21;
  wire [             21:0] s01_xm6_s21;
  wire [             31:0] jdet_abs_s21;
  wire [COV_W+RECIP_W-1:0] ca_prod_s24;
  wire [   22+RECIP_W-1:0] cb_prod_s24;
  wire [   24+RECIP_W-1:0] cc_prod_s24;
  wire [   32+RECIP_W-1:0] nf_prod_s24;
  wire [              5:0] det_msb_s24;

  amv_render_delay #(
      .WIDTH(COV_W),
      .DEPTH(12)
  ) u_delay_s11 (
      .clk(clk),
      .en (set_en),
      .d  (s11_s9),
      .q  (s11_s21)
  );

  amv_render_delay #(
      .WIDTH(24 + 22),
      .DEPTH(11)
  ) u_delay_conic (
      .clk(clk),
      .en (set_en),
      .d  ({s00_x9_s10, s01_xm6_s10}),
      .q  ({s00_x9_s21, s01_xm6_s21})
  );

  amv_render_delay #(
      .WIDTH(32),
      .DEPTH(15)
  ) u_delay_jdet (
      .clk(clk),
      .en (set_en),
      .d  (jdet_abs_s6),
      .q  (jdet_abs_s21)
  );

  amv_ewa_mul #(
      .A_W(COV_W),
      .B_W(RECIP_W)
  ) u_mul_ca (
      .clk    (clk),
      .en     (set_en),
      .a      (s11_s21),
      .b      (rinv_s21),
      .product(ca_prod_s24)
  );

  amv_ewa_mul #(
      .A_W(22),
      .B_W(RECIP_W),
      .A_SIGNED(1)
  ) u_mul_cb (
      .clk    (clk),
      .en     (set_en),
      .a      (s01_xm6_s21),
      .b      (rinv_s21),
      .product(cb_prod_s24)
  );

  amv_ewa_mul #(
      .A_W(24),
      .B_W(RECIP_W)
  ) u_mul_cc (
      .clk    (clk),
      .en     (set_en),
      .a      (s00_x9_s21),
      .b      (rinv_s21),
      .product(cc_prod_s24)
  );

  amv_ewa_mul #(
      .A_W(32),
      .B_W(RECIP_W)
  ) u_mul_nf (
      .clk    (clk),
      .en     (set_en),
      .a      (jdet_abs_s21),
      .b      (rsq_s21),
      .product(nf_prod_s24)
  );

  amv_render_delay #(
      .WIDTH(6),
      .DEPTH(3)
  ) u_delay_msb (
      .clk(clk),
      .en (set_en),
      .d  (det_msb_s21),
      .q  (det_msb_s24)
  );

  // Shift by the determinant exponent
  reg [COV_W+RECIP_W+7:0] ca_scaled_s25;
  reg [   22+RECIP_W+7:0] cb_scaled_s25;
  reg [   24+RECIP_W+7:0] cc_scaled_s25;
  reg [   32+RECIP_W-1:0] nf_scaled_s25;

  always @(posedge clk) begin
    if (set_en) begin
      ca_scaled_s25 <= {ca_prod_s24, 8'd0} >> det_msb_s24;
      cb_scaled_s25 <= $signed({cb_prod_s24, 8'd0}) >>> det_msb_s24;
      cc_scaled_s25 <= {cc_prod_s24, 8'd0} >> det_msb_s24;
      nf_scaled_s25 <= nf_prod_s24 >> (6'd15 + {1'b0, det_msb_s24[5:1]});
    end
  end

  // Saturate the coefficients
  wire cb_negative_s25;
  wire cb_above_s25;
  wire cb_below_s25;

  assign cb_negative_s25 = cb_scaled_s25[22+RECIP_W+7];
  assign cb_above_s25 = ~cb_negative_s25 & (|cb_scaled_s25[22+RECIP_W+7:20]);
  assign cb_below_s25 = cb_negative_s25 & ~((&cb_scaled_s25[22+RECIP_W+7:20]) & (|cb_scaled_s25[19:0]));

  always @(posedge clk) begin
    if (set_en) begin
      set_out_ca <= (|ca_scaled_s25[COV_W+RECIP_W+7:20]) ? CONIC_MAX[19:0] : ca_scaled_s25[19:0];
      set_out_cc <= (|cc_scaled_s25[24+RECIP_W+7:20]) ? CONIC_MAX[19:0] : cc_scaled_s25[19:0];
      if (cb_above_s25) begin
        set_out_cb <= CONIC_MAX[20:0];
      end else if (cb_below_s25) begin
        set_out_cb <= 21'd0 - CONIC_MAX[20:0];
      end else begin
        set_out_cb <= cb_scaled_s25[20:0];
      end
      set_out_nf <= (|nf_scaled_s25[32+RECIP_W-1:16]) ? NORM_MAX[15:0] : nf_scaled_s25[15:0];
    end
  end

  // Lay out lanes for the row width
  wire [4:0] cands_s24;
  reg [LANES*5-1:0] lane_row_table;
  reg [LANES*5-1:0] lane_cand_table;

  amv_render_delay #(
      .WIDTH(5),
      .DEPTH(13)
  ) u_delay_cands (
      .clk(clk),
      .en (set_en),
      .d  (cands_s11),
      .q  (cands_s24)
  );

  reg [4:0] cands_s25;

  always @(posedge clk) begin
    if (set_en) begin
      cands_s25 <= cands_s24;
    end
  end

  genvar gen_lane;
  genvar gen_cands;
  generate
    for (gen_lane = 0; gen_lane < LANES; gen_lane = gen_lane + 1) begin : g_lane
      wire [LANES*10-1:0] choice;
      for (gen_cands = 1; gen_cands <= LANES; gen_cands = gen_cands + 1) begin : g_cands
        localparam integer ROW = gen_lane / gen_cands;
        localparam integer CAND = gen_lane - ROW * gen_cands;
        assign choice[(gen_cands-1)*10+:10] = (cands_s25 == gen_cands) ? {ROW[4:0], CAND[4:0]} : 10'd0;
      end
      always @(*) begin : p_select
        reg [9:0] pick;
        integer option;
        pick = 10'd0;
        for (option = 0; option < LANES; option = option + 1) begin
          pick = pick | choice[option*10+:10];
        end
        lane_row_table[gen_lane*5+:5]  = pick[9:5];
        lane_cand_table[gen_lane*5+:5] = pick[4:0];
      end
    end
  endgenerate

  // Find the room the last candidate of a row leaves in the box
  reg  [SLACK_W-1:0] slack_s12;
  reg  [        4:0] cands_s12;
  wire [SLACK_W-1:0] slack_s20;
  wire [        4:0] cands_s20;
  wire [        2:0] ry_s20;
  wire [        3:0] view_s18;

  always @(posedge clk) begin
    if (set_en) begin
      slack_s12 <= {rx_s11, 1'b0} - cfg_views * (cands_s11 - 5'd1);
      cands_s12 <= cands_s11;
    end
  end

  amv_render_delay #(
      .WIDTH(SLACK_W + 5),
      .DEPTH(8)
  ) u_delay_slack (
      .clk(clk),
      .en (set_en),
      .d  ({slack_s12, cands_s12}),
      .q  ({slack_s20, cands_s20})
  );

  amv_render_delay #(
      .WIDTH(3),
      .DEPTH(10)
  ) u_delay_rows (
      .clk(clk),
      .en (set_en),
      .d  (ry_s10),
      .q  (ry_s20)
  );

  amv_render_delay #(
      .WIDTH(4),
      .DEPTH(17)
  ) u_delay_view (
      .clk(clk),
      .en (set_en),
      .d  (view_s1),
      .q  (view_s18)
  );

  // Find the first candidate of every box row, as the lanes do
  reg [4:0] view_sum_s19[0:BOX_ROWS-1];
  reg [3:0] view_s19;
  reg [3:0] delta_s20[0:BOX_ROWS-1];
  reg [3:0] delta_next[0:BOX_ROWS-1];
  reg [BOX_ROWS-1:0] short_s21;
  reg [BOX_ROWS-1:0] short_next;
  reg [4:0] cands_s21;
  reg [2:0] ry_s21;
  reg [3:0] row_view;
  reg [4:0] view_gap;
  reg [3:0] first;
  wire [INVERSE_TABLE_W-1:0] inverse_table;
  integer box_row;

  // Pad the first-candidate offsets to every view gap so that no read passes their end
  assign inverse_table = {{(INVERSE_TABLE_W - AMV_LAT_INVERSE_W) {1'b0}}, cfg_inverse};

  always @(posedge clk) begin
    if (set_en) begin
      for (box_row = 0; box_row < BOX_ROWS; box_row = box_row + 1) begin
        view_sum_s19[box_row] <= {1'b0, view_low_s18} + {1'b0, cfg_row_step[box_row*4+:4]};
      end
      view_s19 <= view_s18;
    end
  end

  always @(*) begin
    for (box_row = 0; box_row < BOX_ROWS; box_row = box_row + 1) begin
      row_view = (view_sum_s19[box_row] >= {1'b0, cfg_views}) ?
          view_sum_s19[box_row][3:0] - cfg_views : view_sum_s19[box_row][3:0];
      view_gap = {1'b0, view_s19} - {1'b0, row_view};
      delta_next[box_row] = view_gap[4] ? view_gap[3:0] + cfg_views : view_gap[3:0];
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      for (box_row = 0; box_row < BOX_ROWS; box_row = box_row + 1) begin
        delta_s20[box_row] <= delta_next[box_row];
      end
    end
  end

  // Mark the rows whose last candidate falls outside the box
  always @(*) begin
    for (box_row = 0; box_row < BOX_ROWS; box_row = box_row + 1) begin
      first = inverse_table[delta_s20[box_row]*4+:4];
      short_next[box_row] = {2'b00, first} > slack_s20;
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      short_s21 <= short_next;
      cands_s21 <= cands_s20;
      ry_s21    <= ry_s20;
    end
  end

  // Count the lanes ahead of every row
  reg [SPAN_W-1:0] span_s22[1:BOX_ROWS];
  reg [SPAN_W-1:0] span_next[1:BOX_ROWS];
  reg [2:0] ry_s22;
  reg [3:0] short_ahead;

  always @(*) begin
    short_ahead = 4'd0;
    for (box_row = 1; box_row <= BOX_ROWS; box_row = box_row + 1) begin
      short_ahead = short_ahead + {3'd0, short_s21[box_row-1]};
      span_next[box_row] = box_row[3:0] * cands_s21 - {5'd0, short_ahead};
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      for (box_row = 1; box_row <= BOX_ROWS; box_row = box_row + 1) begin
        span_s22[box_row] <= span_next[box_row];
      end
      ry_s22 <= ry_s21;
    end
  end

  // Compare every lane with the row starts. A used lane lies below lane 24, so the row start that
  // it subtracts fits five bits.
  reg [4:0] span_s23[1:BOX_ROWS];
  reg [SPAN_W-1:0] total_s23;
  reg [2:0] ry_s23;
  reg [BOX_ROWS-2:0] before_s23[0:LANES-1];
  integer pack_lane;

  always @(posedge clk) begin
    if (set_en) begin
      for (pack_lane = 0; pack_lane < LANES; pack_lane = pack_lane + 1) begin
        for (box_row = 1; box_row < BOX_ROWS; box_row = box_row + 1) begin
          before_s23[pack_lane][box_row-1] <= (box_row <= {ry_s22, 1'b0}) &&
              (span_s22[box_row] <= pack_lane[SPAN_W-1:0]);
        end
      end
      for (box_row = 1; box_row <= BOX_ROWS; box_row = box_row + 1) begin
        span_s23[box_row] <= span_s22[box_row][4:0];
      end
      total_s23 <= span_s22[{ry_s22, 1'b1}];
      ry_s23    <= ry_s22;
    end
  end

  // Give every lane its row
  reg [4:0] span_s24[0:BOX_ROWS];
  reg [SPAN_W-1:0] total_s24;
  reg [2:0] ry_s24;
  reg [3:0] pack_row_s24[0:LANES-1];
  reg [3:0] pack_row_next[0:LANES-1];
  reg [3:0] rows_before;

  always @(*) begin
    for (pack_lane = 0; pack_lane < LANES; pack_lane = pack_lane + 1) begin
      rows_before = 4'd0;
      for (box_row = 0; box_row < BOX_ROWS - 1; box_row = box_row + 1) begin
        rows_before = rows_before + {3'd0, before_s23[pack_lane][box_row]};
      end
      pack_row_next[pack_lane] = rows_before;
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      for (pack_lane = 0; pack_lane < LANES; pack_lane = pack_lane + 1) begin
        pack_row_s24[pack_lane] <= pack_row_next[pack_lane];
      end
      span_s24[0] <= 5'd0;
      for (box_row = 1; box_row <= BOX_ROWS; box_row = box_row + 1) begin
        span_s24[box_row] <= span_s23[box_row];
      end
      total_s24 <= total_s23;
      ry_s24    <= ry_s23;
    end
  end

  // Give every lane its candidate
  reg [LANES*5-1:0] pack_row_s25;
  reg [LANES*5-1:0] pack_cand_s25;
  reg [LANES*5-1:0] pack_row_final;
  reg [LANES*5-1:0] pack_cand_final;
  reg pack_fits_s25;
  reg [4:0] box_rows_s25;
  reg [4:0] lane_start;

  always @(*) begin
    for (pack_lane = 0; pack_lane < LANES; pack_lane = pack_lane + 1) begin
      lane_start = span_s24[pack_row_s24[pack_lane]];
      if (pack_lane[SPAN_W-1:0] < total_s24) begin
        pack_row_final[pack_lane*5+:5]  = {1'b0, pack_row_s24[pack_lane]};
        pack_cand_final[pack_lane*5+:5] = pack_lane[4:0] - lane_start;
      end else begin
        pack_row_final[pack_lane*5+:5]  = LANE_UNUSED;
        pack_cand_final[pack_lane*5+:5] = 5'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (set_en) begin
      pack_row_s25  <= pack_row_final;
      pack_cand_s25 <= pack_cand_final;
      pack_fits_s25 <= total_s24 <= LANES[SPAN_W-1:0];
      box_rows_s25  <= {1'b0, ry_s24, 1'b1};
    end
  end

  // Pack one pass when the candidates fit, else give every row the same lanes
  always @(posedge clk) begin
    if (set_en) begin
      if (pack_fits_s25) begin
        set_out_lane_row      <= pack_row_s25;
        set_out_lane_cand     <= pack_cand_s25;
        set_out_rows_per_pass <= box_rows_s25;
      end else begin
        set_out_lane_row      <= lane_row_table;
        set_out_lane_cand     <= lane_cand_table;
        set_out_rows_per_pass <= rows_per_pass(cands_s25);
      end
    end
  end

  // Carry job fields to the end
  reg [LAST:2] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LAST - 1) {1'b0}};
    end else if (set_en) begin
      valid_pipe <= {valid_pipe[LAST-1:2], valid_s1};
    end
  end

  assign set_out_valid = valid_pipe[LAST];

  amv_render_delay #(
      .WIDTH(1 + 12 + 4 + 30),
      .DEPTH(LAST - 1)
  ) u_delay_job (
      .clk(clk),
      .en (set_en),
      .d  ({token_s1, y_s1[17:6], view_s1, rgb_s1}),
      .q  ({set_out_token, set_out_token_row, set_out_view, set_out_rgb})
  );

  amv_render_delay #(
      .WIDTH(12),
      .DEPTH(LAST - 2)
  ) u_delay_offset (
      .clk(clk),
      .en (set_en),
      .d  ({fx_s2, fy_s2}),
      .q  ({set_out_fx, set_out_fy})
  );

  amv_render_delay #(
      .WIDTH(1),
      .DEPTH(LAST - 3)
  ) u_delay_kill (
      .clk(clk),
      .en (set_en),
      .d  (kill_s3),
      .q  (set_out_kill)
  );

  amv_render_delay #(
      .WIDTH(8),
      .DEPTH(LAST - 10)
  ) u_delay_box (
      .clk(clk),
      .en (set_en),
      .d  ({rx_s10, ry_s10}),
      .q  ({set_out_rx, set_out_ry})
  );

  amv_render_delay #(
      .WIDTH(COL_W + ROW_W),
      .DEPTH(LAST - 11)
  ) u_delay_origin (
      .clk(clk),
      .en (set_en),
      .d  ({col_low_s11, row_low_s11}),
      .q  ({set_out_col_low, set_out_row_low})
  );

  amv_render_delay #(
      .WIDTH(2),
      .DEPTH(LAST - 17)
  ) u_delay_colour (
      .clk(clk),
      .en (set_en),
      .d  (colour_low_s17[1:0]),
      .q  (set_out_colour_low)
  );

  amv_render_delay #(
      .WIDTH(4),
      .DEPTH(LAST - 18)
  ) u_delay_view_low (
      .clk(clk),
      .en (set_en),
      .d  (view_low_s18),
      .q  (set_out_view_low)
  );

endmodule
