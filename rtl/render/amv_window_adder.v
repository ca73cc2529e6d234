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
    output wire [     OUT_W-1:0] sum
);

  // Pairs over six registered levels, so at most 64 inputs. Node n adds nodes 2n + 1 and 2n + 2,
  // and the captured inputs sit below the last node.
  localparam integer INPUTS = 64;
  localparam integer NODES = INPUTS - 1;

  reg     [ IN_W-1:0] captured[0:INPUTS-1];
  reg     [OUT_W-1:0] node    [ 0:NODES-1];
  reg     [OUT_W-1:0] left    [ 0:NODES-1];
  reg     [OUT_W-1:0] right   [ 0:NODES-1];
  integer             index;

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

  // Pick the two halves of every node
  always @(*) begin
    for (index = 0; index < NODES; index = index + 1) begin
      if (2 * index + 1 < NODES) begin
        left[index]  = node[2*index+1];
        right[index] = node[2*index+2];
      end else begin
        left[index]  = {{(OUT_W - IN_W) {1'b0}}, captured[2*index+1-NODES]};
        right[index] = {{(OUT_W - IN_W) {1'b0}}, captured[2*index+2-NODES]};
      end
    end
  end

  // Add a level a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NODES; index = index + 1) begin
        node[index] <= {OUT_W{1'b0}};
      end
    end else begin
      for (index = 0; index < NODES; index = index + 1) begin
        node[index] <= clear ? {OUT_W{1'b0}} : left[index] + right[index];
      end
    end
  end

  assign sum = node[0];

endmodule
