// Fixed-point to solver-format normalization
module amv_fp_pack #(
    parameter integer IN_W  = 108,
    parameter integer FRAC  = 48,
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_value,
    in_overflow,
    in_tag,
    out_valid,
    out_word,
    out_overflow,
    out_tag
);

  `include "amv_fp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [IN_W-1:0] in_value;
  input wire in_overflow;
  input wire [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg [AMV_FP_W-1:0] out_word;
  output reg out_overflow;
  output reg [TAG_W-1:0] out_tag;

  localparam integer GROUP_W = 8;
  localparam integer GROUP_MIN = 4;
  localparam integer GROUPS_RAW = (IN_W + GROUP_W - 1) / GROUP_W;
  localparam integer GROUPS = (GROUPS_RAW < GROUP_MIN) ? GROUP_MIN : GROUPS_RAW;
  localparam integer PAD_W = GROUPS * GROUP_W;
  localparam integer LOW_PAD = PAD_W - IN_W;
  localparam integer GROUP_IDX_W = 5;
  localparam integer FINE_W = 3;
  localparam integer EXP_CALC_W = 12;
  localparam integer EXP_TOP = IN_W - 1 - FRAC + AMV_FP_EXP_BIAS;
  localparam integer WINDOW_W = AMV_FP_MAN_W + GROUP_W - 1;
  localparam integer EXT_W = PAD_W + WINDOW_W - GROUP_W;

  reg                    valid_s1;
  reg                    sign_s1;
  reg  [     IN_W-1:0]   magnitude_s1;
  reg                    overflow_s1;
  reg  [    TAG_W-1:0]   tag_s1;

  reg                    valid_s2;
  reg                    sign_s2;
  reg                    all_zero_s2;
  reg  [WINDOW_W-1:0]    window_s2;
  reg  [GROUP_IDX_W-1:0] group_s2;
  reg                    overflow_s2;
  reg  [    TAG_W-1:0]   tag_s2;

  reg  [WINDOW_W-1:0]    window;
  reg  [GROUP_IDX_W-1:0] group_count;
  reg                    found;
  reg  [  FINE_W-1:0]    fine;
  reg  [AMV_FP_MAN_W-1:0] mantissa;
  reg  [  31:0]          packed_word;
  reg                    saturate;

  wire [   PAD_W-1:0]    padded;
  wire [   EXT_W-1:0]    extended;
  wire [EXP_CALC_W-1:0]  exponent;

  integer group;
  integer bit_index;

  // Take the magnitude
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    sign_s1 <= in_value[IN_W-1];
    magnitude_s1 <= in_value[IN_W-1] ? (~in_value + 1'b1) : in_value;
    overflow_s1 <= in_overflow;
    tag_s1 <= in_tag;
  end

  // Shift out the leading zero bytes
  generate
    if (LOW_PAD > 0) begin : g_pad
      assign padded = {magnitude_s1, {LOW_PAD{1'b0}}};
    end else begin : g_no_pad
      assign padded = magnitude_s1;
    end
  endgenerate

  assign extended = {padded, {(EXT_W - PAD_W) {1'b0}}};

  always @(*) begin
    window = {WINDOW_W{1'b0}};
    group_count = {GROUP_IDX_W{1'b0}};
    found = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (!found && (|padded[PAD_W-1-group*GROUP_W-:GROUP_W])) begin
        window = extended[EXT_W-1-group*GROUP_W-:WINDOW_W];
        group_count = group[GROUP_IDX_W-1:0];
      end
      found = found | (|padded[PAD_W-1-group*GROUP_W-:GROUP_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    sign_s2 <= sign_s1;
    all_zero_s2 <= ~found;
    window_s2 <= window;
    group_s2 <= group_count;
    overflow_s2 <= overflow_s1;
    tag_s2 <= tag_s1;
  end

  // Shift out the leading zero bits of the top byte
  always @(*) begin
    fine = {FINE_W{1'b0}};
    mantissa = window_s2[WINDOW_W-1-:AMV_FP_MAN_W];
    for (bit_index = GROUP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (window_s2[WINDOW_W-1-bit_index]) begin
        fine = bit_index[FINE_W-1:0];
        mantissa = window_s2[WINDOW_W-1-bit_index-:AMV_FP_MAN_W];
      end
    end
  end

  assign exponent = EXP_TOP[EXP_CALC_W-1:0]
                  - {{(EXP_CALC_W - GROUP_IDX_W - 3) {1'b0}}, group_s2, 3'b000}
                  - {{(EXP_CALC_W - FINE_W) {1'b0}}, fine};

  // Pack, flush below range and saturate above it
  always @(*) begin
    saturate = 1'b0;
    if (all_zero_s2 || exponent[EXP_CALC_W-1]) begin
      packed_word = AMV_FP_ZERO;
    end else if (exponent > AMV_FP_EXP_MAX[EXP_CALC_W-1:0]) begin
      packed_word = {sign_s2, AMV_FP_MAX[30:0]};
      saturate = 1'b1;
    end else begin
      packed_word = {sign_s2, 1'b0, exponent[AMV_FP_EXP_W-1:0], mantissa};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s2;
    end
  end

  always @(posedge clk) begin
    out_word <= packed_word;
    out_overflow <= overflow_s2 | saturate;
    out_tag <= tag_s2;
  end

endmodule
