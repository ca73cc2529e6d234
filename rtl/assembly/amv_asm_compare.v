// Solver-format value comparison
module amv_asm_compare (
    a,
    b,
    equal,
    less
);

  `include "amv_fp.vh"

  input wire [AMV_FP_W-1:0] a;
  input wire [AMV_FP_W-1:0] b;
  output reg equal;
  output reg less;

  wire a_zero;
  wire b_zero;
  wire a_negative;
  wire b_negative;
  wire magnitude_less;
  wire magnitude_equal;

  assign a_zero = a[AMV_FP_ZERO_BIT];
  assign b_zero = b[AMV_FP_ZERO_BIT];
  assign a_negative = a[AMV_FP_SIGN_BIT];
  assign b_negative = b[AMV_FP_SIGN_BIT];

  // Exponent above significand orders normalized magnitudes
  assign magnitude_less = a[AMV_FP_EXP_MSB:0] < b[AMV_FP_EXP_MSB:0];
  assign magnitude_equal = a[AMV_FP_EXP_MSB:0] == b[AMV_FP_EXP_MSB:0];

  always @(*) begin
    if (a_zero && b_zero) begin
      equal = 1'b1;
      less  = 1'b0;
    end else if (a_zero) begin
      equal = 1'b0;
      less  = !b_negative;
    end else if (b_zero) begin
      equal = 1'b0;
      less  = a_negative;
    end else if (a_negative != b_negative) begin
      equal = 1'b0;
      less  = a_negative;
    end else begin
      equal = magnitude_equal;
      less  = a_negative ? !(magnitude_less || magnitude_equal) : magnitude_less;
    end
  end

endmodule
