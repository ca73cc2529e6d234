// Datapath delay line
module amv_shift_pipe #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] stage_data[0:DEPTH-1];

  integer stage;

  always @(posedge clk) begin
    stage_data[0] <= in_data;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      stage_data[stage] <= stage_data[stage-1];
    end
  end

  assign out_data = stage_data[DEPTH-1];

endmodule
