// Feeder word datapath
module amv_asm_feed_words (
    clk,
    rst_n,
    recip_x,
    recip_y,
    in_valid,
    in_stream,
    in_dest,
    in_tag,
    in_mode,
    in_value,
    in_scale,
    in_conf,
    in_pos_x,
    in_pos_y,
    in_col,
    in_row,
    in_corner,
    out_valid,
    out_stream,
    out_dest,
    out_data
);

  `include "amv_fp.vh"
  `include "amv_sizes.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire [15:0] recip_x;
  input wire [15:0] recip_y;
  input wire in_valid;
  input wire in_stream;
  input wire in_dest;
  input wire [AMV_ASM_TAG_W-1:0] in_tag;
  input wire [AMV_ASM_MODE_W-1:0] in_mode;
  input wire [AMV_FP_W-1:0] in_value;
  input wire [AMV_MAP_W-1:0] in_scale;
  input wire [AMV_MATCH_CONF_W-1:0] in_conf;
  input wire [AMV_COORD_W-1:0] in_pos_x;
  input wire [AMV_COORD_W-1:0] in_pos_y;
  input wire [AMV_GRID_X_W-1:0] in_col;
  input wire [AMV_GRID_Y_W-1:0] in_row;
  input wire [AMV_ASM_CORNER_W-1:0] in_corner;
  output wire out_valid;
  output wire out_stream;
  output wire out_dest;
  output wire [AMV_ASM_WORD_W-1:0] out_data;

  // Word kinds
  localparam [2:0] MODE_PASS = 3'd0;
  localparam [2:0] MODE_COUNT = 3'd1;
  localparam [2:0] MODE_WARP = 3'd2;
  localparam [2:0] MODE_SQUARE = 3'd3;
  localparam [2:0] MODE_WEIGHT = 3'd4;
  localparam [2:0] MODE_TARGET = 3'd5;

  // Every word is packed with 56 fraction bits
  localparam integer PACK_W = 76;
  localparam integer PACK_FRAC = 56;
  localparam integer SQUARE_SHIFT = 24;
  localparam integer TARGET_SHIFT = 29;
  localparam integer WARP_SHIFT = 44;
  localparam integer COUNT_SHIFT = 56;

  localparam integer MUL_W = 24;
  localparam integer PRODUCT_W = 57;
  localparam integer FRACTION_W = 17;
  localparam [FRACTION_W-1:0] FRACTION_ONE = 17'h1_0000;
  localparam integer SIDE_W = 1 + 1 + 3 + 3 + 32;
  localparam integer CELL_W = 8 + 7 + 2;
  localparam integer PACK_TAG_W = 1 + 1 + 3 + 1 + 32;

  // Stage valids
  localparam integer LAST_STAGE = 17;
  reg  [LAST_STAGE:1] valid_q;

  // Input stage
  reg                 stream_s1;
  reg                 dest_s1;
  reg  [         2:0] tag_s1;
  reg  [         2:0] mode_s1;
  reg  [        31:0] value_s1;
  reg  [        15:0] scale_s1;
  reg  [         7:0] conf_s1;
  reg  [        13:0] pos_x_s1;
  reg  [        13:0] pos_y_s1;
  reg  [         7:0] col_s1;
  reg  [         6:0] row_s1;
  reg  [         1:0] corner_s1;

  wire [  SIDE_W-1:0] side_s4;
  wire [  SIDE_W-1:0] side_s6;
  wire [  SIDE_W-1:0] side_s9;
  wire [  SIDE_W-1:0] side_s13;
  wire [  CELL_W-1:0] cell_s4;
  wire [         1:0] corner_s5;
  wire [          31:0] scale_s9;

  // Only the low bits of each product can be nonzero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  2*MUL_W-1:0] cell_x_s4;
  wire [  2*MUL_W-1:0] cell_y_s4;
  wire [  2*MUL_W-1:0] scale_conf_s4;
  wire [  2*MUL_W-1:0] beta_s9;
  wire [  2*MUL_W-1:0] low_s13;
  wire [  2*MUL_W-1:0] high_s13;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [FRACTION_W-1:0] fx_s5;
  reg  [FRACTION_W-1:0] fy_s5;
  reg  [FRACTION_W-1:0] u_s6;
  reg  [FRACTION_W-1:0] v_s6;
  reg  [     MUL_W-1:0] x_s10;
  reg  [          32:0] y_s10;
  reg  [  SIDE_W-1:0] side_s10;

  reg  [          15:0] part_low_s14;
  reg  [          24:0] part_mid_s14;
  reg  [          16:0] part_high_s14;
  reg  [  SIDE_W-1:0] side_s14;
  reg  [ PRODUCT_W-1:0] product_s15;
  reg  [  SIDE_W-1:0] side_s15;
  reg  [ PRODUCT_W:0] signed_s16;
  reg  [  SIDE_W-1:0] side_s16;
  reg  [    PACK_W-1:0] aligned_s17;
  reg  [  SIDE_W-1:0] side_s17;

  wire [PACK_TAG_W-1:0] pack_tag;
  wire [          31:0] pack_word;
  // Packing never saturates, since every input lies below 2^20
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  pack_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LAST_STAGE{1'b0}};
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], in_valid};
    end
  end

  // Register the request
  always @(posedge clk) begin
    stream_s1 <= in_stream;
    dest_s1   <= in_dest;
    tag_s1    <= in_tag;
    mode_s1   <= in_mode;
    value_s1  <= in_value;
    scale_s1  <= in_scale;
    conf_s1   <= in_conf;
    pos_x_s1  <= in_pos_x;
    pos_y_s1  <= in_pos_y;
    col_s1    <= in_col;
    row_s1    <= in_row;
    corner_s1 <= in_corner;
  end

  // Scale the positions to cells, and the confidence by the saliency
  amv_mul_24x24 u_mul_cell_x (
      .clk    (clk),
      .a      ({10'd0, pos_x_s1}),
      .b      ({8'd0, recip_x}),
      .product(cell_x_s4)
  );

  amv_mul_24x24 u_mul_cell_y (
      .clk    (clk),
      .a      ({10'd0, pos_y_s1}),
      .b      ({8'd0, recip_y}),
      .product(cell_y_s4)
  );

  // A square multiplies the sample by itself
  amv_mul_24x24 u_mul_scale (
      .clk    (clk),
      .a      ({8'd0, scale_s1}),
      .b      ((mode_s1 == MODE_SQUARE) ? {8'd0, scale_s1} : {16'd0, conf_s1}),
      .product(scale_conf_s4)
  );

  amv_shift_pipe #(
      .WIDTH(SIDE_W),
      .DEPTH(3)
  ) u_side_s4 (
      .clk     (clk),
      .in_data ({stream_s1, dest_s1, tag_s1, mode_s1, value_s1}),
      .out_data(side_s4)
  );

  amv_shift_pipe #(
      .WIDTH(CELL_W),
      .DEPTH(3)
  ) u_cell_s4 (
      .clk     (clk),
      .in_data ({col_s1, row_s1, corner_s1}),
      .out_data(cell_s4)
  );

  // Clamp the fractions to the cell
  always @(posedge clk) begin
    fx_s5 <= cell_fraction(cell_x_s4[29:2], {4'd0, cell_s4[16:9]});
    fy_s5 <= cell_fraction(cell_y_s4[29:2], {5'd0, cell_s4[8:2]});
  end

  amv_shift_pipe #(
      .WIDTH(2),
      .DEPTH(1)
  ) u_corner_s5 (
      .clk     (clk),
      .in_data (cell_s4[1:0]),
      .out_data(corner_s5)
  );

  // Pick the corner's factors
  always @(posedge clk) begin
    u_s6 <= corner_s5[1] ? fx_s5 : FRACTION_ONE - fx_s5;
    v_s6 <= corner_s5[0] ? fy_s5 : FRACTION_ONE - fy_s5;
  end

  amv_shift_pipe #(
      .WIDTH(SIDE_W),
      .DEPTH(2)
  ) u_side_s6 (
      .clk     (clk),
      .in_data (side_s4),
      .out_data(side_s6)
  );

  // Bilinear weight
  amv_mul_24x24 u_mul_beta (
      .clk    (clk),
      .a      ({7'd0, u_s6}),
      .b      ({7'd0, v_s6}),
      .product(beta_s9)
  );

  amv_shift_pipe #(
      .WIDTH(SIDE_W),
      .DEPTH(3)
  ) u_side_s9 (
      .clk     (clk),
      .in_data (side_s6),
      .out_data(side_s9)
  );

  amv_shift_pipe #(
      .WIDTH(32),
      .DEPTH(5)
  ) u_scale_s9 (
      .clk     (clk),
      .in_data (scale_conf_s4[31:0]),
      .out_data(scale_s9)
  );

  // Select the operands of the final product
  always @(posedge clk) begin
    side_s10 <= side_s9;
    case (side_s9[34:32])
      MODE_WEIGHT: begin
        x_s10 <= scale_s9[MUL_W-1:0];
        y_s10 <= beta_s9[32:0];
      end
      MODE_TARGET: begin
        x_s10 <= scale_s9[MUL_W-1:0];
        y_s10 <= side_s9[14] ? {18'd0, ~side_s9[14:0] + 15'd1} : {18'd0, side_s9[14:0]};
      end
      default: begin
        x_s10 <= {{(MUL_W - 1) {1'b0}}, 1'b1};
        y_s10 <= {1'b0, scale_s9};
      end
    endcase
  end

  // Product in two halves of the second operand
  amv_mul_24x24 u_mul_low (
      .clk    (clk),
      .a      (x_s10),
      .b      ({8'd0, y_s10[15:0]}),
      .product(low_s13)
  );

  amv_mul_24x24 u_mul_high (
      .clk    (clk),
      .a      (x_s10),
      .b      ({7'd0, y_s10[32:16]}),
      .product(high_s13)
  );

  amv_shift_pipe #(
      .WIDTH(SIDE_W),
      .DEPTH(3)
  ) u_side_s13 (
      .clk     (clk),
      .in_data (side_s10),
      .out_data(side_s13)
  );

  // Add the halves, carrying across a stage
  always @(posedge clk) begin
    side_s14      <= side_s13;
    part_low_s14  <= low_s13[15:0];
    part_mid_s14  <= {1'b0, low_s13[39:16]} + {1'b0, high_s13[23:0]};
    part_high_s14 <= high_s13[40:24];
  end

  always @(posedge clk) begin
    side_s15    <= side_s14;
    product_s15 <= {part_high_s14 + {16'd0, part_mid_s14[24]}, part_mid_s14[23:0], part_low_s14};
  end

  // Restore the sign of a target
  always @(posedge clk) begin
    side_s16 <= side_s15;
    if (side_s15[34:32] == MODE_TARGET && side_s15[14]) begin
      signed_s16 <= ~{1'b0, product_s15} + 1'b1;
    end else begin
      signed_s16 <= {1'b0, product_s15};
    end
  end

  // Align every kind to the common fraction
  always @(posedge clk) begin
    side_s17 <= side_s16;
    case (side_s16[34:32])
      MODE_COUNT: aligned_s17 <= {side_s16[19:0], {COUNT_SHIFT{1'b0}}};
      MODE_WARP: aligned_s17 <= {side_s16[31:0], {WARP_SHIFT{1'b0}}};
      MODE_SQUARE: aligned_s17 <= {{(PACK_W - 32 - SQUARE_SHIFT) {1'b0}}, signed_s16[31:0],
                                   {SQUARE_SHIFT{1'b0}}};
      MODE_WEIGHT: aligned_s17 <= {{(PACK_W - PRODUCT_W - 1) {1'b0}}, signed_s16};
      MODE_TARGET: aligned_s17 <= {{(PACK_W - 40 - TARGET_SHIFT) {signed_s16[PRODUCT_W]}},
                                   signed_s16[39:0], {TARGET_SHIFT{1'b0}}};
      default: aligned_s17 <= {PACK_W{1'b0}};
    endcase
  end

  amv_fp_from_fixed #(
      .IN_W (PACK_W),
      .FRAC (PACK_FRAC),
      .TAG_W(PACK_TAG_W)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q[LAST_STAGE]),
      .in_value    (aligned_s17),
      .in_tag      ({side_s17[39:35], side_s17[34:32] == MODE_PASS, side_s17[31:0]}),
      .out_valid   (out_valid),
      .out_word    (pack_word),
      .out_overflow(pack_overflow),
      .out_tag     (pack_tag)
  );

  assign out_stream = pack_tag[37];
  assign out_dest = pack_tag[36];
  assign out_data = {pack_tag[35:33], pack_tag[32] ? pack_tag[31:0] : pack_word};

  // Fraction of a u12.2 position within its cell, u1.16
  function [FRACTION_W-1:0] cell_fraction;
    input [29:2] product;
    input [11:0] cell_index;
    begin
      if (product[29:18] < cell_index) begin
        cell_fraction = {FRACTION_W{1'b0}};
      end else if (product[29:18] == cell_index) begin
        cell_fraction = {1'b0, product[17:2]};
      end else begin
        cell_fraction = FRACTION_ONE;
      end
    end
  endfunction

endmodule
