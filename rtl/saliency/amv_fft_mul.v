// FFT twiddle multiplier
module amv_fft_mul (
    input  wire               clk,
    input  wire               en,
    input  wire signed [21:0] a,
    input  wire signed [17:0] b,
    output reg signed  [39:0] product
);

  localparam integer LOW_W = 9;

  wire signed [ 9:0] b_low;
  wire signed [ 8:0] b_high;
  reg signed  [39:0] low_s1;
  reg signed  [39:0] high_s1;

  // Split the twiddle so each stage holds half of the array
  assign b_low  = {1'b0, b[LOW_W-1:0]};
  assign b_high = b[17:LOW_W];

  // Form the partial products
  always @(posedge clk) begin
    if (en) begin
      low_s1  <= a * b_low;
      high_s1 <= a * b_high;
    end
  end

  // Add the shifted upper half
  always @(posedge clk) begin
    if (en) begin
      product <= low_s1 + (high_s1 <<< LOW_W);
    end
  end

endmodule
