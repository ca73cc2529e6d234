// Register slice
module amv_reg_slice #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              main_valid;
  reg  [WIDTH-1:0] main_data;
  reg              skid_valid;
  reg  [WIDTH-1:0] skid_data;
  reg              room;

  wire             main_free;
  wire             push;

  assign main_free = ~main_valid | out_ready;
  assign push = in_valid & room;

  // Valid flags, with ready low through reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
      room <= 1'b0;
    end else if (main_free) begin
      main_valid <= skid_valid | push;
      skid_valid <= 1'b0;
      room <= 1'b1;
    end else if (push) begin
      skid_valid <= 1'b1;
      room <= 1'b0;
    end
  end

  // Data, with the skid word ahead of the input
  always @(posedge clk) begin
    if (main_free) begin
      if (skid_valid) begin
        main_data <= skid_data;
      end else if (push) begin
        main_data <= in_data;
      end
    end else if (push) begin
      skid_data <= in_data;
    end
  end

  assign in_ready  = room;
  assign out_valid = main_valid;
  assign out_data  = main_data;

endmodule
