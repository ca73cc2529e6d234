// Scalar-product lane
module amv_pcs_lane #(
    parameter integer TREE_W = 108
) (
    clk,
    in_a,
    in_b,
    in_negate,
    term_en_s3,
    leaf_sum_s4,
    leaf_carry_s4,
    term_overflow_s4,
    product_word_s4,
    product_overflow_s4
);

  `include "amv_fp.vh"

  input wire clk;
  input wire [AMV_FP_W-1:0] in_a;
  input wire [AMV_FP_W-1:0] in_b;
  input wire in_negate;
  input wire term_en_s3;
  output reg [TREE_W-1:0] leaf_sum_s4;
  output reg leaf_carry_s4;
  output reg term_overflow_s4;
  output reg [AMV_FP_W-1:0] product_word_s4;
  output reg product_overflow_s4;

  localparam integer EXP_SUM_W = 7;
  localparam integer PRODUCT_W = 2 * AMV_FP_MAN_W;
  // Product exponent sum at which a term reaches 2^40 (bit 88 of the accumulator)
  localparam integer TERM_LIMIT = 87;
  localparam integer MAG_W = 88;
  localparam integer WIDE_W = PRODUCT_W + TERM_LIMIT;
  localparam integer SHIFT_W = 8;
  localparam integer SHIFT_BASE = WIDE_W - 2;

  reg  [31:AMV_FP_MAN_W] a_s0;
  reg  [31:AMV_FP_MAN_W] b_s0;
  reg                    negate_s0;
  reg  [  EXP_SUM_W-1:0] exp_sum_s1;
  reg  [  EXP_SUM_W-1:0] exp_sum_s2;
  reg  [  EXP_SUM_W-1:0] exp_sum_s3;
  reg  [            2:1] pipe_sign;
  reg  [            2:1] pipe_zero;
  reg  [            2:1] pipe_term_sign;
  reg                    sign_s3;
  reg                    zero_s3;
  reg                    term_sign_s3;

  wire [  PRODUCT_W-1:0] product_s3;
  wire [    SHIFT_W-1:0] shift_right;
  wire [     WIDE_W-1:0] aligned;
  wire [      MAG_W-1:0] magnitude;
  wire [     TREE_W-1:0] magnitude_ext;
  wire                   term_overflow;
  wire                   term_active;
  wire [           31:0] product_word;
  wire                   product_overflow;
  wire                   unused_aligned_high;

  // Register the sign, zero and exponent fields
  always @(posedge clk) begin
    a_s0 <= in_a[31:AMV_FP_MAN_W];
    b_s0 <= in_b[31:AMV_FP_MAN_W];
    negate_s0 <= in_negate;
  end

  // The multiplier registers its own copies of the significands in step with a_s0 and b_s0
  amv_mul_24x24 #(
      .COPY_INPUTS(1)
  ) u_mul (
      .clk    (clk),
      .a      (in_a[AMV_FP_MAN_W-1:0]),
      .b      (in_b[AMV_FP_MAN_W-1:0]),
      .product(product_s3)
  );

  // Carry exponent sum, signs and zero beside the multiplier
  always @(posedge clk) begin
    exp_sum_s1 <= {1'b0, a_s0[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]} + {1'b0, b_s0[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]};
    pipe_sign[1] <= a_s0[AMV_FP_SIGN_BIT] ^ b_s0[AMV_FP_SIGN_BIT];
    pipe_term_sign[1] <= a_s0[AMV_FP_SIGN_BIT] ^ b_s0[AMV_FP_SIGN_BIT] ^ negate_s0;
    pipe_zero[1] <= a_s0[AMV_FP_ZERO_BIT] | b_s0[AMV_FP_ZERO_BIT];
    exp_sum_s2 <= exp_sum_s1;
    pipe_sign[2] <= pipe_sign[1];
    pipe_term_sign[2] <= pipe_term_sign[1];
    pipe_zero[2] <= pipe_zero[1];
    exp_sum_s3 <= exp_sum_s2;
    sign_s3 <= pipe_sign[2];
    term_sign_s3 <= pipe_term_sign[2];
    zero_s3 <= pipe_zero[2];
  end

  // Align the product to the accumulator, LSB 2^-48, truncating the magnitude
  assign shift_right = SHIFT_BASE[SHIFT_W-1:0] - {1'b0, exp_sum_s3};
  assign aligned = {product_s3, {TERM_LIMIT{1'b0}}} >> shift_right;
  assign magnitude = aligned[MAG_W-1:0];

  // Bits above the magnitude are set only by a term that overflows
  assign unused_aligned_high = ^aligned[WIDE_W-1:MAG_W];
  assign magnitude_ext = {{(TREE_W - MAG_W) {1'b0}}, magnitude};

  assign term_overflow = !zero_s3 && ((exp_sum_s3 > TERM_LIMIT[EXP_SUM_W-1:0])
                      || ((exp_sum_s3 == TERM_LIMIT[EXP_SUM_W-1:0]) && product_s3[PRODUCT_W-1]));
  assign term_active = term_en_s3 && !zero_s3 && !term_overflow;

  // Apply the sign as a complement here and a carry into the lowest segment
  always @(posedge clk) begin
    leaf_sum_s4 <= term_active ? (term_sign_s3 ? ~magnitude_ext : magnitude_ext) : {TREE_W{1'b0}};
    leaf_carry_s4 <= term_active && term_sign_s3;
    term_overflow_s4 <= term_en_s3 && term_overflow;
  end

  // Pack the plain product for the caller
  amv_fp_prod_pack u_pack (
      .product (product_s3),
      .exp_sum (exp_sum_s3),
      .sign    (sign_s3),
      .zero    (zero_s3),
      .word    (product_word),
      .overflow(product_overflow)
  );

  always @(posedge clk) begin
    product_word_s4 <= product_word;
    product_overflow_s4 <= product_overflow;
  end

endmodule
