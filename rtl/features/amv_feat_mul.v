// Two-stage feature multiplier
module amv_feat_mul #(
    parameter integer A_W = 17,
    parameter integer B_W = 17,
    parameter integer SIGNED = 1
) (
    input  wire               clk,
    input  wire               en,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output reg  [A_W+B_W-1:0] product
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer LOW_W = B_W / 2;
  localparam integer HIGH_W = B_W - LOW_W;

  wire signed [     A_W:0] a_ext;
  wire signed [   LOW_W:0] b_low;
  wire signed [  HIGH_W:0] b_high;
  reg signed  [PROD_W-1:0] low_s1;
  reg signed  [PROD_W-1:0] high_s1;

  // Split b so that each stage holds half of the array
  assign a_ext  = {(SIGNED != 0) & a[A_W-1], a};
  assign b_low  = {1'b0, b[LOW_W-1:0]};
  assign b_high = {(SIGNED != 0) & b[B_W-1], b[B_W-1:LOW_W]};

  // Form the partial products
  always @(posedge clk) begin
    if (en) begin
      low_s1  <= a_ext * b_low;
      high_s1 <= a_ext * b_high;
    end
  end

  // Add the shifted upper half
  always @(posedge clk) begin
    if (en) begin
      product <= low_s1 + (high_s1 <<< LOW_W);
    end
  end

endmodule
