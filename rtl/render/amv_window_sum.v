// Split frame accumulator
module amv_window_sum #(
    parameter integer IN_W  = 24,
    parameter integer SUM_W = 48
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [ IN_W-1:0] in_data,
    output wire [SUM_W-1:0] sum
);

  localparam integer LOW_W = IN_W > SUM_W / 2 ? IN_W : SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;

  reg  [ LOW_W-1:0] low;
  reg               carry;
  reg  [HIGH_W-1:0] high;
  reg  [ LOW_W-1:0] low_delay;
  wire [   LOW_W:0] low_next;

  // Add the low half first and carry into the high half a cycle later. The low half is delayed
  // to match, so the output is always a whole sum, one cycle behind.
  assign low_next = {1'b0, low} + {{(LOW_W + 1 - IN_W) {1'b0}}, in_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low <= {LOW_W{1'b0}};
      carry <= 1'b0;
      high <= {HIGH_W{1'b0}};
      low_delay <= {LOW_W{1'b0}};
    end else if (clear) begin
      low <= {LOW_W{1'b0}};
      carry <= 1'b0;
      high <= {HIGH_W{1'b0}};
      low_delay <= {LOW_W{1'b0}};
    end else begin
      {carry, low} <= low_next;
      high <= high + {{(HIGH_W - 1) {1'b0}}, carry};
      low_delay <= low;
    end
  end

  assign sum = {high, low_delay};

endmodule
