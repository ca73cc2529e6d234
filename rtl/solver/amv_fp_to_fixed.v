// Solver-format to fixed-point conversion
module amv_fp_to_fixed #(
    parameter integer OUT_W = 32,
    parameter integer FRAC  = 12,
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_word,
    in_tag,
    out_valid,
    out_value,
    out_overflow,
    out_tag
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [AMV_FP_W-1:0] in_word;
  input wire [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg [OUT_W-1:0] out_value;
  output reg out_overflow;
  output reg [TAG_W-1:0] out_tag;

  localparam integer SHIFT_W = 10;
  localparam integer SHIFT_BASE = OUT_W + AMV_FP_EXP_BIAS + AMV_FP_MAN_W - 1 - FRAC;
  localparam integer BIG_LIMIT = AMV_FP_MAN_W - 1;
  localparam integer WIDE_W = AMV_FP_MAN_W + OUT_W;

  reg                valid_s1;
  reg                sign_s1;
  reg                zero_s1;
  reg                big_s1;
  reg  [OUT_W-1:0]   magnitude_s1;
  reg  [TAG_W-1:0]   tag_s1;

  reg  [OUT_W-1:0]   value;
  reg                overflow;

  wire [SHIFT_W-1:0] right;
  wire               big;
  wire [ WIDE_W-1:0] wide;
  wire [ WIDE_W-1:0] shifted;
  wire [OUT_W-1:0]   most_positive;
  wire [OUT_W-1:0]   most_negative;
  wire               unused_shifted_high;

  // Align the significand to the fixed-point grid, truncating
  assign right = SHIFT_BASE[SHIFT_W-1:0]
               - {{(SHIFT_W - AMV_FP_EXP_W) {1'b0}}, in_word[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]};
  assign big = right[SHIFT_W-1] || (right <= BIG_LIMIT[SHIFT_W-1:0]);
  assign wide = {in_word[AMV_FP_MAN_W-1:0], {OUT_W{1'b0}}};
  assign shifted = wide >> right;

  // Bits above the output can only be set when big saturates the result
  assign unused_shifted_high = ^shifted[WIDE_W-1:OUT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    sign_s1 <= in_word[AMV_FP_SIGN_BIT];
    zero_s1 <= in_word[AMV_FP_ZERO_BIT];
    big_s1 <= big;
    magnitude_s1 <= shifted[OUT_W-1:0];
    tag_s1 <= in_tag;
  end

  // Apply the sign and saturate
  assign most_positive = {1'b0, {(OUT_W - 1) {1'b1}}};
  assign most_negative = {1'b1, {(OUT_W - 1) {1'b0}}};

  always @(*) begin
    value = ~magnitude_s1 + 1'b1;
    overflow = 1'b0;
    if (zero_s1) begin
      value = {OUT_W{1'b0}};
    end else if (!sign_s1) begin
      value = magnitude_s1;
      if (big_s1 || magnitude_s1[OUT_W-1]) begin
        value = most_positive;
        overflow = 1'b1;
      end
    end else if (big_s1 || (magnitude_s1 > most_negative)) begin
      value = most_negative;
      overflow = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always @(posedge clk) begin
    out_value <= value;
    out_overflow <= overflow;
    out_tag <= tag_s1;
  end

endmodule
