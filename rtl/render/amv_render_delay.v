// Render pipeline delay line
module amv_render_delay #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] stage[0:DEPTH-1];

  integer index;

  // Shift on enable
  always @(posedge clk) begin
    if (en) begin
      stage[0] <= d;
      for (index = 1; index < DEPTH; index = index + 1) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  assign q = stage[DEPTH-1];

endmodule
