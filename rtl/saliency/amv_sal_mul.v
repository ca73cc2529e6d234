// Two-stage signed multiplier
module amv_sal_mul #(
    parameter integer A_W   = 22,
    parameter integer B_W   = 22,
    parameter integer LOW_W = 11
) (
    input  wire                      clk,
    input  wire                      en,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output reg signed  [A_W+B_W-1:0] product
);

  localparam integer P_W = A_W + B_W;
  localparam integer UPPER_W = P_W - LOW_W;
  localparam integer MID_W = UPPER_W / 2;
  localparam integer TOP_W = UPPER_W - MID_W;

  wire signed [      LOW_W:0] b_low;
  wire signed [B_W-LOW_W-1:0] b_high;
  reg signed  [      P_W-1:0] low_s1;
  reg signed  [  UPPER_W-1:0] high_s1;
  wire        [      MID_W:0] mid_sum;
  wire        [    TOP_W-1:0] top_sum;
  wire        [    TOP_W-1:0] top_sum_carry;

  // Split the second operand across the two stages
  assign b_low  = {1'b0, b[LOW_W-1:0]};
  assign b_high = b[B_W-1:LOW_W];

  // Form the partial products
  always @(posedge clk) begin
    if (en) begin
      low_s1  <= a * b_low;
      high_s1 <= a * b_high;
    end
  end

  // Add the shifted upper half in two segments. Both sums of the top segment
  // are formed, and the carry of the middle segment picks one, so that no
  // carry runs across the whole product width in this stage.
  assign mid_sum = {1'b0, low_s1[LOW_W+:MID_W]} + {1'b0, high_s1[0+:MID_W]};
  assign top_sum = low_s1[P_W-1-:TOP_W] + high_s1[UPPER_W-1-:TOP_W];
  assign top_sum_carry = low_s1[P_W-1-:TOP_W] + high_s1[UPPER_W-1-:TOP_W] + 1'b1;

  always @(posedge clk) begin
    if (en) begin
      product <= {mid_sum[MID_W] ? top_sum_carry : top_sum, mid_sum[MID_W-1:0], low_s1[LOW_W-1:0]};
    end
  end

endmodule
