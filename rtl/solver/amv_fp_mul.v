// Solver-format multiplier
module amv_fp_mul #(
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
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
  input wire [AMV_FP_W-1:0] in_a;
  input wire [AMV_FP_W-1:0] in_b;
  input wire [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg [AMV_FP_W-1:0] out_word;
  output reg out_overflow;
  output reg [TAG_W-1:0] out_tag;

  localparam integer MUL_STAGES = 3;
  localparam integer EXP_SUM_W = 7;
  localparam integer SIDE_W = TAG_W + EXP_SUM_W + 2;

  reg  [MUL_STAGES-1:0] valid_pipe;
  reg  [    SIDE_W-1:0] side_pipe    [0:MUL_STAGES-1];

  wire [          47:0] product;
  wire [    SIDE_W-1:0] side_in;
  wire [          31:0] packed_word;
  wire                  packed_overflow;
  wire [ EXP_SUM_W-1:0] exp_sum;
  wire                  sign;
  wire                  zero;
  wire [     TAG_W-1:0] tag;

  integer stage;

  // Carry sign, zero and exponent sum beside the multiplier
  assign side_in = {in_tag,
                    {1'b0, in_a[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]} + {1'b0, in_b[AMV_FP_EXP_MSB:AMV_FP_EXP_LSB]},
                    in_a[AMV_FP_SIGN_BIT] ^ in_b[AMV_FP_SIGN_BIT],
                    in_a[AMV_FP_ZERO_BIT] | in_b[AMV_FP_ZERO_BIT]};

  amv_mul_24x24 u_mul (
      .clk    (clk),
      .a      (in_a[AMV_FP_MAN_W-1:0]),
      .b      (in_b[AMV_FP_MAN_W-1:0]),
      .product(product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {MUL_STAGES{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[MUL_STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe[0] <= side_in;
    for (stage = 1; stage < MUL_STAGES; stage = stage + 1) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
  end

  assign {tag, exp_sum, sign, zero} = side_pipe[MUL_STAGES-1];

  amv_fp_prod_pack u_pack (
      .product (product),
      .exp_sum (exp_sum),
      .sign    (sign),
      .zero    (zero),
      .word    (packed_word),
      .overflow(packed_overflow)
  );

  // Register the packed result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_pipe[MUL_STAGES-1];
    end
  end

  always @(posedge clk) begin
    out_word <= packed_word;
    out_overflow <= packed_overflow;
    out_tag <= tag;
  end

endmodule
