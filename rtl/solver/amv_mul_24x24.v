// Pipelined 24x24 multiplier
module amv_mul_24x24 (
    input  wire        clk,
    input  wire [23:0] a,
    input  wire [23:0] b,
    output wire [47:0] product
);

  localparam integer HALF_W = 12;
  localparam integer OPERAND_W = 24;

  reg  [OPERAND_W-1:0] low_low_s1;
  reg  [OPERAND_W-1:0] low_high_s1;
  reg  [OPERAND_W-1:0] high_low_s1;
  reg  [OPERAND_W-1:0] high_high_s1;
  reg  [OPERAND_W+1:0] low_sum_s2;
  reg  [OPERAND_W-1:0] high_sum_s2;
  reg  [OPERAND_W-1:0] upper_s3;
  reg  [OPERAND_W-1:0] lower_s3;

  wire [  HALF_W-1:0] a_low;
  wire [  HALF_W-1:0] a_high;
  wire [  HALF_W-1:0] b_low;
  wire [  HALF_W-1:0] b_high;

  assign a_low  = a[HALF_W-1:0];
  assign a_high = a[OPERAND_W-1:HALF_W];
  assign b_low  = b[HALF_W-1:0];
  assign b_high = b[OPERAND_W-1:HALF_W];

  // Form four 12x12 partial products
  always @(posedge clk) begin
    low_low_s1   <= a_low * b_low;
    low_high_s1  <= a_low * b_high;
    high_low_s1  <= a_high * b_low;
    high_high_s1 <= a_high * b_high;
  end

  // Sum the lower and upper halves apart, keeping the lower carries. The upper
  // sum never reaches 2^24 and needs no carry bit.
  always @(posedge clk) begin
    low_sum_s2 <= {2'b00, low_low_s1}
                + {2'b00, low_high_s1[HALF_W-1:0], {HALF_W{1'b0}}}
                + {2'b00, high_low_s1[HALF_W-1:0], {HALF_W{1'b0}}};
    high_sum_s2 <= high_high_s1
                 + {{HALF_W{1'b0}}, low_high_s1[OPERAND_W-1:HALF_W]}
                 + {{HALF_W{1'b0}}, high_low_s1[OPERAND_W-1:HALF_W]};
  end

  // Add the lower carries into the upper half
  always @(posedge clk) begin
    upper_s3 <= high_sum_s2
              + {{(OPERAND_W-2){1'b0}}, low_sum_s2[OPERAND_W+1:OPERAND_W]};
    lower_s3 <= low_sum_s2[OPERAND_W-1:0];
  end

  assign product = {upper_s3, lower_s3};

endmodule
