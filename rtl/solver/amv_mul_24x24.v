// Pipelined 24x24 multiplier
module amv_mul_24x24 #(
    parameter integer COPY_INPUTS = 0
) (
    input  wire        clk,
    input  wire [23:0] a,
    input  wire [23:0] b,
    output wire [47:0] product
);

  localparam integer OPERAND_W = 24;
  localparam integer PART_W = 8;
  localparam integer PRODUCT_W = 2 * PART_W;

  reg     [PRODUCT_W-1:0] part_s1     [0:2][0:2];
  reg     [OPERAND_W+2:0] low_sum_s2;
  reg     [OPERAND_W-1:0] high_sum_s2;
  reg     [OPERAND_W-1:0] upper_s3;
  reg     [OPERAND_W-1:0] lower_s3;

  wire    [   PART_W-1:0] a_part_in   [0:2][0:2];
  wire    [   PART_W-1:0] b_part_in   [0:2][0:2];

  integer                 a_part;
  integer                 b_part;
  genvar row;
  genvar col;

  // Operand parts of each partial product
  generate
    for (row = 0; row < 3; row = row + 1) begin : g_row
      for (col = 0; col < 3; col = col + 1) begin : g_col
        if (COPY_INPUTS != 0) begin : g_reg
          // Give every partial product its own operand registers, kept apart,
          // so that no operand bit drives the recoding of three products.
          (* keep *)reg [PART_W-1:0] a_copy;
          (* keep *)reg [PART_W-1:0] b_copy;

          always @(posedge clk) begin
            a_copy <= a[row*PART_W+:PART_W];
            b_copy <= b[col*PART_W+:PART_W];
          end

          assign a_part_in[row][col] = a_copy;
          assign b_part_in[row][col] = b_copy;
        end else begin : g_wire
          assign a_part_in[row][col] = a[row*PART_W+:PART_W];
          assign b_part_in[row][col] = b[col*PART_W+:PART_W];
        end
      end
    end
  endgenerate

  // Form nine 8x8 partial products, part_s1[i][k] at weight 2^(8i + 8k)
  always @(posedge clk) begin
    for (a_part = 0; a_part < 3; a_part = a_part + 1) begin
      for (b_part = 0; b_part < 3; b_part = b_part + 1) begin
        part_s1[a_part][b_part] <= a_part_in[a_part][b_part] * b_part_in[a_part][b_part];
      end
    end
  end

  // Sum the lower and upper halves apart, keeping the lower carries. The upper
  // sum never reaches 2^24 and needs no carry bit.
  always @(posedge clk) begin
    low_sum_s2 <= {11'd0, part_s1[0][0]}
                + {3'd0, part_s1[0][1], 8'd0}
                + {3'd0, part_s1[1][0], 8'd0}
                + {3'd0, part_s1[0][2][7:0], 16'd0}
                + {3'd0, part_s1[1][1][7:0], 16'd0}
                + {3'd0, part_s1[2][0][7:0], 16'd0};
    high_sum_s2 <= {16'd0, part_s1[0][2][15:8]}
                 + {16'd0, part_s1[1][1][15:8]}
                 + {16'd0, part_s1[2][0][15:8]}
                 + {8'd0, part_s1[1][2]}
                 + {8'd0, part_s1[2][1]}
                 + {part_s1[2][2], 8'd0};
  end

  // Add the lower carries into the upper half
  always @(posedge clk) begin
    upper_s3 <= high_sum_s2 + {{(OPERAND_W - 3) {1'b0}}, low_sum_s2[OPERAND_W+2:OPERAND_W]};
    lower_s3 <= low_sum_s2[OPERAND_W-1:0];
  end

  assign product = {upper_s3, lower_s3};

endmodule
