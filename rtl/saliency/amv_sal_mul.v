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

  wire signed [      LOW_W:0] b_low;
  wire signed [B_W-LOW_W-1:0] b_high;
  reg signed  [      P_W-1:0] low_s1;
  reg signed  [      P_W-1:0] high_s1;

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

  // Add the shifted upper half
  always @(posedge clk) begin
    if (en) begin
      product <= low_s1 + (high_s1 <<< LOW_W);
    end
  end

endmodule
