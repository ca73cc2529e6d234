// Render lane
module amv_ewa_lane (
    clk,
    en,
    cfg_views,
    cfg_inverse,
    cfg_row_step,
    cfg_col_count,
    cfg_row_count,
    lane_rr_r1,
    lane_cand_r1,
    lane_ok_r1,
    view_low_r1,
    two_ry_r1,
    ry_r1,
    fy_r1,
    row_low_r1,
    view_r2,
    col_low_r4,
    rx_r4,
    colour_low_r4,
    fx_r5,
    ca_r9,
    cb_r9,
    cc_r9,
    nf_r16,
    rgb_r19,
    lane_weight_r20,
    lane_emit_r20,
    lane_emit_r23,
    lane_weight_r23,
    lane_value_r23,
    lane_off_r22,
    lane_rr_r22
);

  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire en;
  input wire [AMV_LATTICE_FIELD_W-1:0] cfg_views;
  input wire [AMV_LAT_INVERSE_W-1:0] cfg_inverse;
  input wire [AMV_LAT_ROW_STEP_W-1:0] cfg_row_step;
  input wire [AMV_COL_COUNT_W-1:0] cfg_col_count;
  input wire [AMV_PANEL_Y_W-1:0] cfg_row_count;
  input wire [AMV_BOX_RR_W-1:0] lane_rr_r1;
  input wire [AMV_LANE_INDEX_W-1:0] lane_cand_r1;
  input wire lane_ok_r1;
  input wire [AMV_VIEW_ID_W-1:0] view_low_r1;
  input wire [AMV_BOX_SPAN_W-1:0] two_ry_r1;
  input wire [AMV_BOX_RY_W-1:0] ry_r1;
  input wire [AMV_BOX_FRAC_W-1:0] fy_r1;
  input wire [AMV_BOX_ROW_W-1:0] row_low_r1;
  input wire [AMV_VIEW_ID_W-1:0] view_r2;
  input wire [AMV_BOX_COL_W-1:0] col_low_r4;
  input wire [AMV_BOX_RX_W-1:0] rx_r4;
  input wire [AMV_COLOUR_W-1:0] colour_low_r4;
  input wire [AMV_BOX_FRAC_W-1:0] fx_r5;
  input wire [AMV_CONIC_W-1:0] ca_r9;
  input wire [AMV_CONIC_CROSS_W-1:0] cb_r9;
  input wire [AMV_CONIC_W-1:0] cc_r9;
  input wire [AMV_NORM_W-1:0] nf_r16;
  input wire [AMV_PIXEL_W-1:0] rgb_r19;
  output wire [AMV_LANE_WEIGHT_W-1:0] lane_weight_r20;
  output wire lane_emit_r20;
  output wire lane_emit_r23;
  output wire [AMV_LANE_WEIGHT_W-1:0] lane_weight_r23;
  output wire [AMV_LANE_VALUE_W-1:0] lane_value_r23;
  output wire [AMV_LANE_OFF_W-1:0] lane_off_r22;
  output wire [AMV_BOX_RR_W-1:0] lane_rr_r22;

  localparam [25:0] Q9_LIMIT = 26'd5184;
  localparam integer CODE_W = 10;
  localparam [5:0] ROW_STEPS = 6'd15;
  localparam integer ROW_STEP_TABLE_W = 16 * AMV_LATTICE_ENTRY_W;
  localparam integer INVERSE_TABLE_W = 16 * AMV_LATTICE_ENTRY_W;

  // Reduce a small sum modulo three
  function automatic [1:0] mod3;
    input [7:0] value;
    reg [7:0] rest;
    integer step;
    begin
      rest = value;
      for (step = 6; step >= 0; step = step - 1) begin
        if (rest >= (8'd3 << step)) begin
          rest = rest - (8'd3 << step);
        end
      end
      mod3 = rest[1:0];
    end
  endfunction

  // Find the row, its start view and dy
  reg                         used_r2;
  reg  [                 4:0] view_sum_r2;
  reg  [                 8:0] cand_step_r2;
  reg  [                 9:0] dy_r2;
  reg                         row_ok_r2;
  reg  [                 5:0] rr_r2;

  wire [ROW_STEP_TABLE_W-1:0] row_step_table;
  wire [                 3:0] row_step;
  wire [                14:0] row;

  // Only the low four bits of the distance in rows reach the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 9:0] row_dist;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad the row steps to every index so that no read passes their end
  assign row_step_table = {{(ROW_STEP_TABLE_W - AMV_LAT_ROW_STEP_W) {1'b0}}, cfg_row_step};
  assign row_step = (lane_rr_r1 < ROW_STEPS) ? row_step_table[lane_rr_r1[3:0]*4+:4] : 4'd0;
  assign row = row_low_r1 + {9'd0, lane_rr_r1};
  assign row_dist = {4'd0, lane_rr_r1} - {7'd0, ry_r1};

  always @(posedge clk) begin
    if (en) begin
      used_r2      <= lane_ok_r1 & (lane_rr_r1 <= {2'b00, two_ry_r1});
      view_sum_r2  <= {1'b0, view_low_r1} + {1'b0, row_step};
      cand_step_r2 <= cfg_views * lane_cand_r1;
      dy_r2        <= {row_dist[3:0], 6'd0} - {{4{fy_r1[5]}}, fy_r1};
      row_ok_r2    <= ~row[14] & (row[13:0] < {2'b00, cfg_row_count});
      rr_r2        <= lane_rr_r1;
    end
  end

  // Count views to the splat view
  reg  [3:0] delta_r3;
  wire [3:0] row_view;
  wire [4:0] view_gap;

  assign row_view = (view_sum_r2 >= {1'b0, cfg_views}) ? view_sum_r2[3:0] - cfg_views : view_sum_r2[3:0];
  assign view_gap = {1'b0, view_r2} - {1'b0, row_view};

  always @(posedge clk) begin
    if (en) begin
      delta_r3 <= view_gap[4] ? view_gap[3:0] + cfg_views : view_gap[3:0];
    end
  end

  // Offset the column from the box
  reg  [                7:0] off_r4;
  wire [INVERSE_TABLE_W-1:0] inverse_table;
  wire [                3:0] first;

  // A used lane steps at most 46 columns, so the top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                8:0] cand_step_r3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       used_r3;
  wire                       row_ok_r3;
  wire [                9:0] dy_r3;
  wire [                5:0] rr_r3;

  // Pad the first-candidate offsets to every view gap so that no read passes their end
  assign inverse_table = {{(INVERSE_TABLE_W - AMV_LAT_INVERSE_W) {1'b0}}, cfg_inverse};
  assign first = inverse_table[delta_r3*4+:4];

  amv_render_delay #(
      .WIDTH(9 + 1 + 1 + 10 + 6),
      .DEPTH(1)
  ) u_delay_r3 (
      .clk(clk),
      .en (en),
      .d  ({cand_step_r2, used_r2, row_ok_r2, dy_r2, rr_r2}),
      .q  ({cand_step_r3, used_r3, row_ok_r3, dy_r3, rr_r3})
  );

  always @(posedge clk) begin
    if (en) begin
      off_r4 <= {4'd0, first} + cand_step_r3[7:0];
    end
  end

  // Place the column and its colour
  reg  [15:0] col_r5;

  // A used lane lies within 31 columns of the centre, so six bits of the step count suffice
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ 8:0] dxs_r5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         col_ok_r5;
  reg  [ 1:0] colour_r5;
  wire        used_r4;
  wire        row_ok_r4;
  wire [ 9:0] dy_r4;

  amv_render_delay #(
      .WIDTH(1 + 1 + 10),
      .DEPTH(1)
  ) u_delay_r4 (
      .clk(clk),
      .en (en),
      .d  ({used_r3, row_ok_r3, dy_r3}),
      .q  ({used_r4, row_ok_r4, dy_r4})
  );

  always @(posedge clk) begin
    if (en) begin
      col_r5    <= col_low_r4 + {8'd0, off_r4};
      dxs_r5    <= {1'b0, off_r4} - {4'd0, rx_r4};
      col_ok_r5 <= used_r4 & row_ok_r4 & ({1'b0, off_r4} <= {3'd0, rx_r4, 1'b0});
      colour_r5 <= mod3({6'd0, colour_low_r4} + off_r4);
    end
  end

  // Form dX and check the panel
  reg  [11:0] dx_r6;
  reg         inside_r6;
  wire [ 9:0] dy_r5;

  amv_render_delay #(
      .WIDTH(10),
      .DEPTH(1)
  ) u_delay_r5 (
      .clk(clk),
      .en (en),
      .d  (dy_r4),
      .q  (dy_r5)
  );

  always @(posedge clk) begin
    if (en) begin
      dx_r6     <= {dxs_r5[5:0], 6'd0} - {{6{fx_r5[5]}}, fx_r5};
      inside_r6 <= col_ok_r5 & ~col_r5[15] & (col_r5[14:0] < {1'b0, cfg_col_count});
    end
  end

  // Multiply the distances
  wire [ 9:0] dy_r6;

  // The squares are shifted down by six and fit 16 and 12 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] dx_dx_r9;
  wire [21:0] dx_dy_r9;
  wire [19:0] dy_dy_r9;
  /* verilator lint_on UNUSEDSIGNAL */

  amv_render_delay #(
      .WIDTH(10),
      .DEPTH(1)
  ) u_delay_r6 (
      .clk(clk),
      .en (en),
      .d  (dy_r5),
      .q  (dy_r6)
  );

  amv_ewa_mul #(
      .A_W(12),
      .B_W(12),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_xx (
      .clk    (clk),
      .en     (en),
      .a      (dx_r6),
      .b      (dx_r6),
      .product(dx_dx_r9)
  );

  amv_ewa_mul #(
      .A_W(12),
      .B_W(10),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_xy (
      .clk    (clk),
      .en     (en),
      .a      (dx_r6),
      .b      (dy_r6),
      .product(dx_dy_r9)
  );

  amv_ewa_mul #(
      .A_W(10),
      .B_W(10),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_yy (
      .clk    (clk),
      .en     (en),
      .a      (dy_r6),
      .b      (dy_r6),
      .product(dy_dy_r9)
  );

  // Apply the conic
  wire [35:0] term_xx_r12;
  wire [36:0] term_xy_r12;
  wire [31:0] term_yy_r12;

  amv_ewa_mul #(
      .A_W(20),
      .B_W(16)
  ) u_mul_ca (
      .clk    (clk),
      .en     (en),
      .a      (ca_r9),
      .b      (dx_dx_r9[21:6]),
      .product(term_xx_r12)
  );

  amv_ewa_mul #(
      .A_W(21),
      .B_W(16),
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_cb (
      .clk    (clk),
      .en     (en),
      .a      (cb_r9),
      .b      (dx_dy_r9[21:6]),
      .product(term_xy_r12)
  );

  amv_ewa_mul #(
      .A_W(20),
      .B_W(12)
  ) u_mul_cc (
      .clk    (clk),
      .en     (en),
      .a      (cc_r9),
      .b      (dy_dy_r9[17:6]),
      .product(term_yy_r12)
  );

  // Sum the form in halves
  reg [20:0] form_low_r13;
  reg [18:0] form_high_r13;

  // The low 12 bits of the form are shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  reg [37:0] form_r14;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (en) begin
      form_low_r13  <= {2'b00, term_xx_r12[18:0]} + {2'b00, term_xy_r12[18:0]} + {2'b00, term_yy_r12[18:0]};
      form_high_r13 <= {2'b00, term_xx_r12[35:19]} + {term_xy_r12[36], term_xy_r12[36:19]}
                     + {6'd0, term_yy_r12[31:19]};
      form_r14 <= {form_high_r13 + {17'd0, form_low_r13[20:19]}, form_low_r13[18:0]};
    end
  end

  // Index the exponent table
  reg  [ 8:0] exp_index_r15;
  reg         near_r15;
  wire        form_negative;
  wire [25:0] q9;

  assign form_negative = form_r14[37];
  assign q9 = form_r14[37:12];

  always @(posedge clk) begin
    if (en) begin
      exp_index_r15 <= form_negative ? 9'd0 : q9[12:4];
      near_r15      <= form_negative | (q9 < Q9_LIMIT);
    end
  end

  // Look up the exponent
  reg  [15:0] exp_r16;
  wire [15:0] exp_value;

  amv_exp_table u_exp (
      .index(exp_index_r15),
      .value(exp_value)
  );

  always @(posedge clk) begin
    if (en) begin
      exp_r16 <= exp_value;
    end
  end

  // Scale to the weight

  // The weight is the product shifted down by 19
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] weight_prod_r19;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [12:0] weight_r20;
  reg         emit_r20;
  reg  [ 9:0] code_r20;
  wire        inside_r15;
  wire        near_r19;
  wire        inside_r19;
  wire [ 1:0] colour_r19;

  amv_render_delay #(
      .WIDTH(1),
      .DEPTH(9)
  ) u_delay_inside (
      .clk(clk),
      .en (en),
      .d  (inside_r6),
      .q  (inside_r15)
  );

  amv_render_delay #(
      .WIDTH(2),
      .DEPTH(4)
  ) u_delay_near (
      .clk(clk),
      .en (en),
      .d  ({near_r15, inside_r15}),
      .q  ({near_r19, inside_r19})
  );

  amv_render_delay #(
      .WIDTH(2),
      .DEPTH(14)
  ) u_delay_colour (
      .clk(clk),
      .en (en),
      .d  (colour_r5),
      .q  (colour_r19)
  );

  amv_ewa_mul #(
      .A_W(16),
      .B_W(16)
  ) u_mul_weight (
      .clk    (clk),
      .en     (en),
      .a      (nf_r16),
      .b      (exp_r16),
      .product(weight_prod_r19)
  );

  always @(posedge clk) begin
    if (en) begin
      weight_r20 <= weight_prod_r19[31:19];
      emit_r20   <= near_r19 & inside_r19 & (weight_prod_r19[31:19] != 13'd0);
      case (colour_r19)
        2'd0:    code_r20 <= rgb_r19[2*CODE_W+:CODE_W];
        2'd1:    code_r20 <= rgb_r19[CODE_W+:CODE_W];
        default: code_r20 <= rgb_r19[0+:CODE_W];
      endcase
    end
  end

  assign lane_weight_r20 = weight_r20;
  assign lane_emit_r20   = emit_r20;

  // Weight the colour code
  wire [22:0] value_r23;

  amv_ewa_mul #(
      .A_W(13),
      .B_W(10)
  ) u_mul_value (
      .clk    (clk),
      .en     (en),
      .a      (weight_r20),
      .b      (code_r20),
      .product(value_r23)
  );

  amv_render_delay #(
      .WIDTH(1 + 13),
      .DEPTH(3)
  ) u_delay_weight (
      .clk(clk),
      .en (en),
      .d  ({emit_r20, weight_r20}),
      .q  ({lane_emit_r23, lane_weight_r23})
  );

  amv_render_delay #(
      .WIDTH(8),
      .DEPTH(18)
  ) u_delay_off (
      .clk(clk),
      .en (en),
      .d  (off_r4),
      .q  (lane_off_r22)
  );

  amv_render_delay #(
      .WIDTH(6),
      .DEPTH(19)
  ) u_delay_rr (
      .clk(clk),
      .en (en),
      .d  (rr_r3),
      .q  (lane_rr_r22)
  );

  assign lane_value_r23 = value_r23;

endmodule
