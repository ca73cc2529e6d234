// Render pipelined multiplier
module amv_ewa_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 16,
    parameter integer A_SIGNED = 0,
    parameter integer B_SIGNED = 0
) (
    input  wire               clk,
    input  wire               en,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer A_LO_W = A_W / 2;
  localparam integer A_HI_W = A_W - A_LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer SPLIT_W = PROD_W / 2;
  localparam integer UPPER_W = PROD_W - SPLIT_W;

  wire signed [   A_LO_W:0] a_low;
  wire signed [   A_HI_W:0] a_high;
  wire signed [   B_LO_W:0] b_low;
  wire signed [   B_HI_W:0] b_high;
  wire        [ PROD_W-1:0] term_ll;
  wire        [ PROD_W-1:0] term_lh;
  wire        [ PROD_W-1:0] term_hl;
  wire        [ PROD_W-1:0] term_hh;

  reg signed  [ PROD_W-1:0] low_low_s1;
  reg signed  [ PROD_W-1:0] low_high_s1;
  reg signed  [ PROD_W-1:0] high_low_s1;
  reg signed  [ PROD_W-1:0] high_high_s1;
  reg         [SPLIT_W+1:0] lower_s2;
  reg         [UPPER_W-1:0] upper_s2;
  reg         [ PROD_W-1:0] product_s3;

  // Split each operand in halves. Only the upper halves carry a sign.
  assign a_low  = {1'b0, a[A_LO_W-1:0]};
  assign a_high = {(A_SIGNED != 0) & a[A_W-1], a[A_W-1:A_LO_W]};
  assign b_low  = {1'b0, b[B_LO_W-1:0]};
  assign b_high = {(B_SIGNED != 0) & b[B_W-1], b[B_W-1:B_LO_W]};

  // Form the partial products
  always @(posedge clk) begin
    if (en) begin
      low_low_s1   <= a_low * b_low;
      low_high_s1  <= a_low * b_high;
      high_low_s1  <= a_high * b_low;
      high_high_s1 <= a_high * b_high;
    end
  end

  assign term_ll = low_low_s1;
  assign term_lh = low_high_s1 << B_LO_W;
  assign term_hl = high_low_s1 << A_LO_W;
  assign term_hh = high_high_s1 << (A_LO_W + B_LO_W);

  // Sum the lower and upper halves apart
  always @(posedge clk) begin
    if (en) begin
      lower_s2 <= {2'b00, term_ll[SPLIT_W-1:0]} + {2'b00, term_lh[SPLIT_W-1:0]}
                + {2'b00, term_hl[SPLIT_W-1:0]} + {2'b00, term_hh[SPLIT_W-1:0]};
      upper_s2 <= term_ll[PROD_W-1:SPLIT_W] + term_lh[PROD_W-1:SPLIT_W]
                + term_hl[PROD_W-1:SPLIT_W] + term_hh[PROD_W-1:SPLIT_W];
    end
  end

  // Carry the lower sum into the upper half
  always @(posedge clk) begin
    if (en) begin
      product_s3 <= {
        upper_s2 + {{(UPPER_W - 2) {1'b0}}, lower_s2[SPLIT_W+1:SPLIT_W]}, lower_s2[SPLIT_W-1:0]
      };
    end
  end

  assign product = product_s3;

endmodule
