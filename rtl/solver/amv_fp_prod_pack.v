// Product normalization
module amv_fp_prod_pack (
    product,
    exp_sum,
    sign,
    zero,
    word,
    overflow
);

  `include "amv_fp.vh"

  input wire [2*AMV_FP_MAN_W-1:0] product;
  input wire [AMV_FP_EXP_W:0] exp_sum;
  input wire sign;
  input wire zero;
  output reg [AMV_FP_W-1:0] word;
  output reg overflow;

  localparam integer EXP_CALC_W = 8;

  wire                  top_bit;
  wire [AMV_FP_MAN_W-1:0] man;
  wire [EXP_CALC_W-1:0] exp_biased;
  wire                  unused_product_low;

  // Take the significand below the leading one, at bit 47 or 46
  assign top_bit = product[47];
  assign man = top_bit ? product[47:24] : product[46:23];

  // The low product bits fall below the truncated significand
  assign unused_product_low = ^product[22:0];

  // Exponent is exp_sum - 24, plus one when the product reaches bit 47
  assign exp_biased = {1'b0, exp_sum} + {{(EXP_CALC_W - 1) {1'b0}}, top_bit} - 8'd24;

  always @(*) begin
    word = AMV_FP_ZERO;
    overflow = 1'b0;
    if (!zero) begin
      if (exp_biased[EXP_CALC_W-1]) begin
        word = AMV_FP_ZERO;
      end else if (exp_biased > AMV_FP_EXP_MAX[EXP_CALC_W-1:0]) begin
        word = {sign, AMV_FP_MAX[30:0]};
        overflow = 1'b1;
      end else begin
        word = {sign, 1'b0, exp_biased[AMV_FP_EXP_W-1:0], man};
      end
    end
  end

endmodule
