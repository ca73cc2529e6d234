// Synchronous FIFO model for the proofs of its users
module amv_sync_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [ ADDR_W:0] level
);

  // The FIFO proof shows that the FIFO presents its oldest word within this many cycles
  localparam integer HIDE_MAX = 2;

  reg     [ ADDR_W:0] count;
  reg                 room;
  reg                 shown;
  reg     [      1:0] hidden;
  reg     [WIDTH-1:0] entry     [0:DEPTH-1];
  wire    [ ADDR_W:0] count_next;
  wire                shown_next;
  wire                push;
  wire                pop;
  integer             index;

  // Leave these undriven, so that the proof chooses when a word is shown and what is shown
  // while none is
  wire                show_any;
  wire    [WIDTH-1:0] data_any;

  assign push = in_valid & room;
  assign pop = out_valid & out_ready;
  assign count_next = count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};

  // Show the oldest word when the proof chooses, at the latest after HIDE_MAX cycles, and keep
  // it until it is taken
  assign shown_next = (count_next != {(ADDR_W + 1) {1'b0}}) &
      ((shown & ~pop) | show_any | (hidden == HIDE_MAX[1:0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {(ADDR_W + 1) {1'b0}};
      room <= 1'b0;
      shown <= 1'b0;
      hidden <= 2'd0;
    end else begin
      count <= count_next;
      room <= count_next != DEPTH[ADDR_W:0];
      shown <= shown_next;
      hidden <= ((count_next != {(ADDR_W + 1) {1'b0}}) & ~shown_next) ? hidden + 1'b1 : 2'd0;
    end
  end

  // Words oldest first
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (push && index == count - {{ADDR_W{1'b0}}, pop}) begin
        entry[index] <= in_data;
      end else if (pop && index < DEPTH - 1) begin
        entry[index] <= entry[index+1];
      end
    end
  end

  assign in_ready = room;
  assign out_valid = shown;
  assign out_data = shown ? entry[0] : data_any;
  assign level = count;

endmodule
