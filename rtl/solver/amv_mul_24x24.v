// Pipelined 24x24 multiplier
module amv_mul_24x24 #(
    parameter integer COPY_INPUTS = 0
) (
    input  wire        clk,
    input  wire [23:0] a,
    input  wire [23:0] b,
    output wire [47:0] product
);

  localparam integer HALF_W = 12;
  localparam integer OPERAND_W = 24;

  reg     [OPERAND_W-1:0] part_s1     [0:1][0:1];
  reg     [OPERAND_W+1:0] low_sum_s2;
  reg     [OPERAND_W-1:0] high_sum_s2;
  reg     [OPERAND_W-1:0] upper_s3;
  reg     [OPERAND_W-1:0] lower_s3;

  wire    [   HALF_W-1:0] a_half_in   [0:1][0:1];
  wire    [   HALF_W-1:0] b_half_in   [0:1][0:1];

  integer                 a_half;
  integer                 b_half;
  genvar row;
  genvar col;

  // Operand halves of each partial product
  generate
    for (row = 0; row < 2; row = row + 1) begin : g_row
      for (col = 0; col < 2; col = col + 1) begin : g_col
        if (COPY_INPUTS != 0) begin : g_copy
          // Give every partial product its own operand registers, kept apart,
          // so that no operand bit drives the recoding of two products.
          (* keep *)reg [HALF_W-1:0] a_copy;
          (* keep *)reg [HALF_W-1:0] b_copy;

          always @(posedge clk) begin
            a_copy <= a[row*HALF_W+:HALF_W];
            b_copy <= b[col*HALF_W+:HALF_W];
          end

          assign a_half_in[row][col] = a_copy;
          assign b_half_in[row][col] = b_copy;
        end else begin : g_direct
          assign a_half_in[row][col] = a[row*HALF_W+:HALF_W];
          assign b_half_in[row][col] = b[col*HALF_W+:HALF_W];
        end
      end
    end
  endgenerate

  // Form four 12x12 partial products, part_s1[i][k] at weight 2^(12i + 12k)
  always @(posedge clk) begin
    for (a_half = 0; a_half < 2; a_half = a_half + 1) begin
      for (b_half = 0; b_half < 2; b_half = b_half + 1) begin
        part_s1[a_half][b_half] <= a_half_in[a_half][b_half] * b_half_in[a_half][b_half];
      end
    end
  end

  // Sum the lower and upper halves apart, keeping the lower carries. The upper
  // sum never reaches 2^24 and needs no carry bit.
  always @(posedge clk) begin
    low_sum_s2 <= {2'b00, part_s1[0][0]}
                + {2'b00, part_s1[0][1][HALF_W-1:0], {HALF_W{1'b0}}}
                + {2'b00, part_s1[1][0][HALF_W-1:0], {HALF_W{1'b0}}};
    high_sum_s2 <= part_s1[1][1]
                 + {{HALF_W{1'b0}}, part_s1[0][1][OPERAND_W-1:HALF_W]}
                 + {{HALF_W{1'b0}}, part_s1[1][0][OPERAND_W-1:HALF_W]};
  end

  // Add the lower carries into the upper half
  always @(posedge clk) begin
    upper_s3 <= high_sum_s2 + {{(OPERAND_W - 2) {1'b0}}, low_sum_s2[OPERAND_W+1:OPERAND_W]};
    lower_s3 <= low_sum_s2[OPERAND_W-1:0];
  end

  assign product = {upper_s3, lower_s3};

endmodule
