// Subpixel normalizer
module amv_normalize (
    clk,
    rst_n,
    cfg_zero_code,
    norm_in_valid,
    norm_in_ready,
    norm_in_data,
    norm_out_valid,
    norm_out_ready,
    norm_out_data,
    norm_out_sof,
    norm_out_eol
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire [AMV_CHANNEL_W-1:0] cfg_zero_code;
  input wire norm_in_valid;
  output wire norm_in_ready;
  input wire [AMV_RSUM_W-1:0] norm_in_data;
  output reg norm_out_valid;
  input wire norm_out_ready;
  output reg [AMV_VID_DATA_W-1:0] norm_out_data;
  output reg norm_out_sof;
  output reg norm_out_eol;

  localparam integer CHANNELS = 3;
  localparam integer CODE_W = AMV_CHANNEL_W;
  localparam integer CODE_MAX = 1023;
  localparam integer PRODUCT_W = AMV_VSUM_W + 17;
  localparam integer QUOTIENT_W = PRODUCT_W - 16;
  localparam integer INTERP_LATENCY = 6;
  localparam integer STAGES = 12;

  wire              pipe_en;
  reg               norm_alive;
  reg  [STAGES-1:0] valid_pipe;
  wire [       1:0] flags_out;

  assign pipe_en = ~norm_out_valid | norm_out_ready;
  assign norm_in_ready = pipe_en & norm_alive;

  // Track valid words through the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_alive <= 1'b0;
      valid_pipe <= {STAGES{1'b0}};
    end else begin
      norm_alive <= 1'b1;
      if (pipe_en) begin
        valid_pipe <= {valid_pipe[STAGES-2:0], norm_in_valid & norm_alive};
      end
    end
  end

  amv_render_delay #(
      .WIDTH(2),
      .DEPTH(STAGES - 1)
  ) u_flags (
      .clk(clk),
      .en (pipe_en),
      .d  ({norm_in_data[AMV_RSUM_EOL_BIT], norm_in_data[AMV_RSUM_SOF_BIT]}),
      .q  (flags_out)
  );

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [        AMV_WSUM_W-1:0] weight_in;
      wire [        AMV_VSUM_W-1:0] value_in;
      wire [AMV_INTERP_VALUE_W-1:0] recip_s6;
      wire [                   4:0] msb_s6;
      wire [        AMV_VSUM_W-1:0] value_s6;
      wire                          zero_s6;
      reg  [         PRODUCT_W-1:0] product_s7;
      reg  [         PRODUCT_W-1:0] product_s8;
      reg  [         PRODUCT_W-1:0] product_s9;
      reg  [                   4:0] msb_s7;
      reg  [                   4:0] msb_s8;
      reg  [                   4:0] msb_s9;
      reg  [                   4:0] msb_s10;
      reg                           zero_s7;
      reg                           zero_s8;
      reg                           zero_s9;
      reg                           zero_s10;
      reg  [         PRODUCT_W-1:0] rounded_s10;
      reg  [         PRODUCT_W-1:0] quotient;
      reg  [            CODE_W-1:0] code_s11;

      assign weight_in = norm_in_data[channel*AMV_RSUM_SUB_W+:AMV_WSUM_W];
      assign value_in  = norm_in_data[channel*AMV_RSUM_SUB_W+AMV_WSUM_W+:AMV_VSUM_W];

      amv_render_interp #(
          .VALUE_W(AMV_WSUM_W),
          .MSB_W  (5)
      ) u_recip (
          .clk    (clk),
          .en     (pipe_en),
          .rsqrt  (1'b0),
          .value  (weight_in),
          .result (recip_s6),
          .msb_out(msb_s6)
      );

      amv_render_delay #(
          .WIDTH(AMV_VSUM_W + 1),
          .DEPTH(INTERP_LATENCY)
      ) u_value (
          .clk(clk),
          .en (pipe_en),
          .d  ({weight_in == {AMV_WSUM_W{1'b0}}, value_in}),
          .q  ({zero_s6, value_s6})
      );

      // Multiply the value sum by the reciprocal
      always @(posedge clk) begin
        if (pipe_en) begin
          product_s7 <= value_s6 * recip_s6;
          product_s8 <= product_s7;
          product_s9 <= product_s8;
          msb_s7     <= msb_s6;
          msb_s8     <= msb_s7;
          msb_s9     <= msb_s8;
          zero_s7    <= zero_s6;
          zero_s8    <= zero_s7;
          zero_s9    <= zero_s8;
        end
      end

      // Round at bit 15 + e
      always @(posedge clk) begin
        if (pipe_en) begin
          rounded_s10 <= product_s9 + ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << ({1'b0, msb_s9} + 6'd15));
          msb_s10 <= msb_s9;
          zero_s10 <= zero_s9;
        end
      end

      // Shift down and clamp to the code range
      always @(*) begin
        quotient = rounded_s10 >> ({1'b0, msb_s10} + 6'd16);
      end

      always @(posedge clk) begin
        if (pipe_en) begin
          if (zero_s10) begin
            code_s11 <= cfg_zero_code;
          end else if (quotient[QUOTIENT_W-1:0] > {{(QUOTIENT_W - CODE_W) {1'b0}}, CODE_MAX[CODE_W-1:0]}) begin
            code_s11 <= CODE_MAX[CODE_W-1:0];
          end else begin
            code_s11 <= quotient[CODE_W-1:0];
          end
        end
      end

      // The shift is at least 16, so the top 16 quotient bits are always zero
      wire unused_quotient;
      assign unused_quotient = ^quotient[PRODUCT_W-1:QUOTIENT_W];
    end
  endgenerate

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_out_valid <= 1'b0;
    end else if (pipe_en) begin
      norm_out_valid <= valid_pipe[STAGES-2];
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      norm_out_data <= {2'b00, g_channel[0].code_s11, g_channel[1].code_s11, g_channel[2].code_s11};
      norm_out_sof <= flags_out[0];
      norm_out_eol <= flags_out[1];
    end
  end

endmodule
