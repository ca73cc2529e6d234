// Reciprocal and inverse square root by table
module amv_render_interp #(
    parameter integer VALUE_W = 41,
    parameter integer MSB_W   = 6
) (
    clk,
    en,
    rsqrt,
    value,
    result,
    msb_out
);

  `include "amv_render.vh"

  input wire clk;
  input wire en;
  input wire rsqrt;
  input wire [VALUE_W-1:0] value;
  output reg [AMV_INTERP_VALUE_W-1:0] result;
  output wire [MSB_W-1:0] msb_out;

  localparam integer MANT_W = 16;
  localparam integer FRAC_W = 9;
  localparam integer LATENCY = 6;
  localparam integer MANT_TOP = MANT_W - 1;

  reg     [           VALUE_W-1:0] value_s1;
  reg                              rsqrt_s1;
  reg     [             MSB_W-1:0] msb_s1;
  reg     [            MANT_W-1:0] mant_s2;
  reg                              rsqrt_s2;
  reg                              msb_odd_s2;
  reg     [AMV_INTERP_VALUE_W-1:0] lo_s3;
  reg     [AMV_INTERP_VALUE_W-1:0] hi_s3;
  reg     [            FRAC_W-1:0] frac_s3;
  reg     [AMV_INTERP_VALUE_W-1:0] lo_s4;
  reg     [                  15:0] step_s4;
  reg     [            FRAC_W-1:0] frac_s4;
  reg     [AMV_INTERP_VALUE_W-1:0] lo_s5;
  reg     [                  24:0] slope_s5;
  reg     [             MSB_W-1:0] msb_pipe    [2:LATENCY];

  reg     [             MSB_W-1:0] msb_find;
  wire    [             MSB_W-1:0] shift_left;
  wire    [             MSB_W-1:0] shift_right;
  wire    [           VALUE_W-1:0] value_down;
  wire    [                   1:0] table_sel;
  wire    [AMV_INTERP_VALUE_W-1:0] table_lo;
  wire    [AMV_INTERP_VALUE_W-1:0] table_hi;
  wire                             unused_bits;

  integer                          bit_index;
  integer                          stage_index;

  // Find the leading one
  always @(*) begin
    msb_find = {MSB_W{1'b0}};
    for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        msb_find = bit_index[MSB_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      value_s1 <= value;
      rsqrt_s1 <= rsqrt;
      msb_s1   <= msb_find;
    end
  end

  // Normalize to 16 bits with the leading one on top
  assign shift_left  = MANT_TOP[MSB_W-1:0] - msb_s1;
  assign shift_right = msb_s1 - MANT_TOP[MSB_W-1:0];
  assign value_down  = value_s1 >> shift_right;

  always @(posedge clk) begin
    if (en) begin
      if (msb_s1 <= MANT_TOP[MSB_W-1:0]) begin
        mant_s2 <= value_s1[MANT_W-1:0] << shift_left;
      end else begin
        mant_s2 <= value_down[MANT_W-1:0];
      end
      rsqrt_s2   <= rsqrt_s1;
      msb_odd_s2 <= msb_s1[0];
    end
  end

  // Look up both neighbours
  assign table_sel = rsqrt_s2 ? (msb_odd_s2 ? 2'd2 : 2'd1) : 2'd0;

  amv_interp_table u_table (
      .table_sel(table_sel),
      .index    (mant_s2[14:9]),
      .value_lo (table_lo),
      .value_hi (table_hi)
  );

  always @(posedge clk) begin
    if (en) begin
      lo_s3   <= table_lo;
      hi_s3   <= table_hi;
      frac_s3 <= mant_s2[FRAC_W-1:0];
    end
  end

  // Interpolate between the neighbours
  always @(posedge clk) begin
    if (en) begin
      lo_s4    <= lo_s3;
      step_s4  <= lo_s3[15:0] - hi_s3[15:0];
      frac_s4  <= frac_s3;
      lo_s5    <= lo_s4;
      slope_s5 <= step_s4 * frac_s4;
      result   <= lo_s5 - {1'b0, slope_s5[24:FRAC_W]};
    end
  end

  // Carry the exponent alongside
  always @(posedge clk) begin
    if (en) begin
      msb_pipe[2] <= msb_s1;
      for (stage_index = 3; stage_index <= LATENCY; stage_index = stage_index + 1) begin
        msb_pipe[stage_index] <= msb_pipe[stage_index-1];
      end
    end
  end

  assign msb_out = msb_pipe[LATENCY];

  // After normalization the leading one sits on bit 15 with zeros above it. The
  // step between neighbours fits in 16 bits and the low slope bits are truncated.
  assign unused_bits = ^{value_down[VALUE_W-1:MANT_W], mant_s2[MANT_TOP], hi_s3[16],
                         slope_s5[FRAC_W-1:0]};

endmodule
