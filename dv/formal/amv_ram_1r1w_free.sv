// Free-data RAM for control proofs
module amv_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // Leave the read data undriven, so the proof takes any value for it
  wire [WIDTH-1:0] any_data;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= any_data;
    end
  end

endmodule
