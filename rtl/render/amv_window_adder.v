// Pipelined adder tree
module amv_window_adder #(
    parameter integer COUNT = 32,
    parameter integer IN_W  = 16,
    parameter integer OUT_W = 22
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  clear,
    input  wire [COUNT*IN_W-1:0] in_data,
    output reg  [     OUT_W-1:0] sum
);

  // Four inputs a stage over three stages, so at most 64 inputs
  localparam integer INPUTS = 64;
  localparam integer QUADS = 16;
  localparam integer PAIRS = 4;

  reg     [ IN_W-1:0] captured  [0:INPUTS-1];
  reg     [OUT_W-1:0] quad_sum  [ 0:QUADS-1];
  reg     [OUT_W-1:0] group_sum [ 0:PAIRS-1];
  reg     [OUT_W-1:0] quad_next [ 0:QUADS-1];
  reg     [OUT_W-1:0] group_next[ 0:PAIRS-1];
  reg     [OUT_W-1:0] sum_next;
  integer             index;
  integer             part;

  // Capture the inputs, zero past COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < INPUTS; index = index + 1) begin
        captured[index] <= {IN_W{1'b0}};
      end
    end else begin
      for (index = 0; index < INPUTS; index = index + 1) begin
        if (clear || index >= COUNT) begin
          captured[index] <= {IN_W{1'b0}};
        end else begin
          captured[index] <= in_data[index*IN_W+:IN_W];
        end
      end
    end
  end

  // Add in groups of four
  always @(*) begin
    for (index = 0; index < QUADS; index = index + 1) begin
      quad_next[index] = {OUT_W{1'b0}};
      for (part = 0; part < 4; part = part + 1) begin
        quad_next[index] = quad_next[index] + {{(OUT_W - IN_W) {1'b0}}, captured[4*index+part]};
      end
    end
    for (index = 0; index < PAIRS; index = index + 1) begin
      group_next[index] = {OUT_W{1'b0}};
      for (part = 0; part < 4; part = part + 1) begin
        group_next[index] = group_next[index] + quad_sum[4*index+part];
      end
    end
    sum_next = {OUT_W{1'b0}};
    for (part = 0; part < PAIRS; part = part + 1) begin
      sum_next = sum_next + group_sum[part];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < QUADS; index = index + 1) begin
        quad_sum[index] <= {OUT_W{1'b0}};
      end
      for (index = 0; index < PAIRS; index = index + 1) begin
        group_sum[index] <= {OUT_W{1'b0}};
      end
      sum <= {OUT_W{1'b0}};
    end else if (clear) begin
      for (index = 0; index < QUADS; index = index + 1) begin
        quad_sum[index] <= {OUT_W{1'b0}};
      end
      for (index = 0; index < PAIRS; index = index + 1) begin
        group_sum[index] <= {OUT_W{1'b0}};
      end
      sum <= {OUT_W{1'b0}};
    end else begin
      for (index = 0; index < QUADS; index = index + 1) begin
        quad_sum[index] <= quad_next[index];
      end
      for (index = 0; index < PAIRS; index = index + 1) begin
        group_sum[index] <= group_next[index];
      end
      sum <= sum_next;
    end
  end

endmodule
