// FFT delay feedback stage
module amv_fft_stage #(
    parameter integer STAGE = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               step,
    input  wire               active,
    input  wire               halve,
    input  wire               in_live,
    input  wire               in_keep,
    input  wire signed [21:0] in_re,
    input  wire signed [21:0] in_im,
    output wire               out_live,
    output wire               out_keep,
    output wire signed [21:0] out_re,
    output wire signed [21:0] out_im
);

  localparam integer DATA_W = 22;
  localparam integer POINT_W = 2 * DATA_W + 1;
  localparam integer SPAN = 256 >> STAGE;
  localparam integer CNT_W = 9 - STAGE;
  localparam integer ADDR_W = (CNT_W > 1) ? CNT_W - 1 : 1;
  localparam integer TRIVIAL = (STAGE >= 7) ? 1 : 0;
  localparam integer ROUND_W = 16;

  wire                      advance;
  reg         [  CNT_W-1:0] count;
  reg                       has_previous;
  wire                      upper_phase;
  wire        [POINT_W-1:0] delay_in;
  wire        [POINT_W-1:0] delay_out;
  wire                      held_keep;
  wire signed [ DATA_W-1:0] held_re;
  wire signed [ DATA_W-1:0] held_im;
  wire signed [   DATA_W:0] sum_re;
  wire signed [   DATA_W:0] sum_im;
  wire signed [   DATA_W:0] diff_re;
  wire signed [   DATA_W:0] diff_im;
  wire signed [ DATA_W-1:0] sum_re_out;
  wire signed [ DATA_W-1:0] sum_im_out;
  wire signed [ DATA_W-1:0] diff_re_out;
  wire signed [ DATA_W-1:0] diff_im_out;

  reg                       bf_live_s1;
  reg                       bf_keep_s1;
  reg signed  [ DATA_W-1:0] bf_re_s1;
  reg signed  [ DATA_W-1:0] bf_im_s1;
  reg         [        3:0] live_pipe;
  reg         [        3:0] keep_pipe;

  // Count the points of this stage
  assign advance = step && in_live && active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count        <= {CNT_W{1'b0}};
      has_previous <= 1'b0;
    end else if (clear) begin
      count        <= {CNT_W{1'b0}};
      has_previous <= 1'b0;
    end else if (advance) begin
      count <= count + 1'b1;
      if (&count) begin
        has_previous <= 1'b1;
      end
    end
  end

  assign upper_phase = count[CNT_W-1];

  // Butterfly against the delay line
  assign held_keep = delay_out[POINT_W-1];
  assign held_re = delay_out[2*DATA_W-1:DATA_W];
  assign held_im = delay_out[DATA_W-1:0];

  assign sum_re = held_re + in_re + $signed({{DATA_W{1'b0}}, halve});
  assign sum_im = held_im + in_im + $signed({{DATA_W{1'b0}}, halve});
  assign diff_re = held_re - in_re + $signed({{DATA_W{1'b0}}, halve});
  assign diff_im = held_im - in_im + $signed({{DATA_W{1'b0}}, halve});

  assign sum_re_out = halve ? sum_re[DATA_W:1] : sum_re[DATA_W-1:0];
  assign sum_im_out = halve ? sum_im[DATA_W:1] : sum_im[DATA_W-1:0];
  assign diff_re_out = halve ? diff_re[DATA_W:1] : diff_re[DATA_W-1:0];
  assign diff_im_out = halve ? diff_im[DATA_W:1] : diff_im[DATA_W-1:0];

  assign delay_in = upper_phase ? {in_keep, diff_re_out, diff_im_out} : {in_keep, in_re, in_im};

  amv_fft_delay #(
      .WIDTH (POINT_W),
      .DEPTH (SPAN),
      .ADDR_W(ADDR_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .advance(advance),
      .din    (delay_in),
      .dout   (delay_out)
  );

  // Register the butterfly output; a bypassed stage passes its input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_live_s1 <= 1'b0;
      bf_keep_s1 <= 1'b0;
    end else if (clear) begin
      bf_live_s1 <= 1'b0;
      bf_keep_s1 <= 1'b0;
    end else if (step) begin
      bf_live_s1 <= in_live;
      if (!active) begin
        bf_keep_s1 <= in_keep;
      end else if (upper_phase) begin
        bf_keep_s1 <= in_keep;
      end else begin
        bf_keep_s1 <= held_keep && has_previous;
      end
    end
  end

  always @(posedge clk) begin
    if (step) begin
      if (!active) begin
        bf_re_s1 <= in_re;
        bf_im_s1 <= in_im;
      end else if (upper_phase) begin
        bf_re_s1 <= sum_re_out;
        bf_im_s1 <= sum_im_out;
      end else begin
        bf_re_s1 <= held_re;
        bf_im_s1 <= held_im;
      end
    end
  end

  // Carry the flags along the multiplier
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_pipe <= 4'd0;
      keep_pipe <= 4'd0;
    end else if (clear) begin
      live_pipe <= 4'd0;
      keep_pipe <= 4'd0;
    end else if (step) begin
      live_pipe <= {live_pipe[2:0], bf_live_s1};
      keep_pipe <= {keep_pipe[2:0], bf_keep_s1};
    end
  end

  assign out_live = live_pipe[3];
  assign out_keep = keep_pipe[3];

  generate
    if (TRIVIAL != 0) begin : g_trivial
      reg signed [DATA_W-1:0] re_pipe      [0:3];
      reg signed [DATA_W-1:0] im_pipe      [0:3];
      reg                     bf_rotate_s1;
      integer                 i;

      // Mark the points that take twiddle index 128
      always @(posedge clk) begin
        if (step) begin
          bf_rotate_s1 <= (STAGE == 7) && active && !upper_phase && count[0];
        end
      end

      // Rotate by minus i where the twiddle index is 128
      always @(posedge clk) begin
        if (step) begin
          re_pipe[0] <= bf_rotate_s1 ? bf_im_s1 : bf_re_s1;
          im_pipe[0] <= bf_rotate_s1 ? -bf_re_s1 : bf_im_s1;
          for (i = 1; i < 4; i = i + 1) begin
            re_pipe[i] <= re_pipe[i-1];
            im_pipe[i] <= im_pipe[i-1];
          end
        end
      end

      assign out_re = re_pipe[3];
      assign out_im = im_pipe[3];
    end else begin : g_multiply
      wire [      7:0] twiddle_index;
      wire [CNT_W-2:0] position;

      // Twiddle of the lower outputs, one for the upper ones
      assign position = count[CNT_W-2:0];
      assign twiddle_index = upper_phase ? 8'd0 : ({{(9 - CNT_W) {1'b0}}, position} << STAGE);

      wire signed [       17:0] cos_value;
      wire signed [       17:0] sin_value;
      wire signed [       39:0] re_cos;
      wire signed [       39:0] im_sin;
      wire signed [       39:0] im_cos;
      wire signed [       39:0] re_sin;
      reg signed  [ROUND_W+6:0] re_low_s4;
      reg signed  [ROUND_W+6:0] im_low_s4;
      reg signed  [       20:0] re_high_s4;
      reg signed  [       20:0] im_high_s4;
      reg signed  [ DATA_W-1:0] re_s5;
      reg signed  [ DATA_W-1:0] im_s5;
      wire signed [       24:0] re_full;
      wire signed [       24:0] im_full;

      // Look up the twiddle with the butterfly
      amv_fft_twiddle u_twiddle (
          .clk      (clk),
          .en       (step),
          .index    (twiddle_index),
          .cos_value(cos_value),
          .sin_value(sin_value)
      );

      // Multiply by the twiddle, two stages
      amv_fft_mul u_re_cos (
          .clk    (clk),
          .en     (step),
          .a      (bf_re_s1),
          .b      (cos_value),
          .product(re_cos)
      );

      amv_fft_mul u_im_sin (
          .clk    (clk),
          .en     (step),
          .a      (bf_im_s1),
          .b      (sin_value),
          .product(im_sin)
      );

      amv_fft_mul u_im_cos (
          .clk    (clk),
          .en     (step),
          .a      (bf_im_s1),
          .b      (cos_value),
          .product(im_cos)
      );

      amv_fft_mul u_re_sin (
          .clk    (clk),
          .en     (step),
          .a      (bf_re_s1),
          .b      (sin_value),
          .product(re_sin)
      );

      // Sum the low 20 bits with the rounding constant, then the high parts with their carry.
      // The low sum reaches 2^21 + 2^15, so it needs 23 bits with its sign.
      always @(posedge clk) begin
        if (step) begin
          re_low_s4 <= $signed({3'b000, re_cos[19:0]}) + $signed({3'b000, im_sin[19:0]}) + 23'sd32768;
          im_low_s4 <= $signed({3'b000, im_cos[19:0]}) - $signed({3'b000, re_sin[19:0]}) + 23'sd32768;
          re_high_s4 <= re_cos[39:20] + im_sin[39:20];
          im_high_s4 <= im_cos[39:20] - re_sin[39:20];
        end
      end

      assign re_full = ($signed(
          {re_high_s4, 4'd0}
      )) + ($signed(
          {{2{re_low_s4[ROUND_W+6]}}, re_low_s4}
      ) >>> ROUND_W);
      assign im_full = ($signed(
          {im_high_s4, 4'd0}
      )) + ($signed(
          {{2{im_low_s4[ROUND_W+6]}}, im_low_s4}
      ) >>> ROUND_W);

      always @(posedge clk) begin
        if (step) begin
          re_s5 <= re_full[DATA_W-1:0];
          im_s5 <= im_full[DATA_W-1:0];
        end
      end

      wire unused_high;
      assign unused_high = ^{re_full[24:DATA_W], im_full[24:DATA_W]};

      assign out_re = re_s5;
      assign out_im = im_s5;
    end
  endgenerate

endmodule
