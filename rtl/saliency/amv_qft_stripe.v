// Stripe saliency and edges
module amv_qft_stripe (
    clk,
    rst_n,
    qs_start,
    qs_small,
    qs_busy,
    qs_done,
    ring_lines,
    ring_first_line,
    ring_rd_en,
    ring_rd_addr,
    ring_rd_data,
    out_valid,
    out_ready,
    out_view,
    out_value,
    out_edge
);

  `include "amv_sizes.vh"

  localparam integer SAL_W = 20;
  localparam integer EDGE_W = 13;

  input wire clk;
  input wire rst_n;
  input wire qs_start;
  input wire qs_small;
  output reg qs_busy;
  output reg qs_done;
  input wire [8:0] ring_lines;
  output reg [8:0] ring_first_line;
  output wire ring_rd_en;
  output wire [14:0] ring_rd_addr;
  input wire [31:0] ring_rd_data;
  output wire out_valid;
  input wire out_ready;
  output wire out_view;
  output wire [SAL_W-1:0] out_value;
  output wire [EDGE_W-1:0] out_edge;

  localparam integer DATA_W = 22;
  localparam integer WORD_W = 2 * DATA_W;
  localparam integer COL_W = 9;
  localparam integer ROW_W = 5;
  localparam integer ADDR_W = COL_W + ROW_W;
  localparam integer OWN_DEPTH = 18 * 512;
  localparam [10:0] FLUSH_EXTRA = 11'd45;
  localparam [5:0] STRIPE_LAST = 6'd31;
  localparam integer S_LATENCY = 7;
  localparam integer PN_LATENCY = 19;
  localparam integer READ_LATENCY = AMV_SAL_READ_LATENCY;

  localparam [1:0] LENGTH_512 = 2'd0;
  localparam [1:0] LENGTH_256 = 2'd1;
  localparam [1:0] LENGTH_32 = 2'd2;
  localparam [1:0] LENGTH_16 = 2'd3;

  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_WAIT = 3'd1;
  localparam [2:0] RS_CLEAR = 3'd2;
  localparam [2:0] RS_FEED = 3'd3;
  localparam [2:0] RS_DRAIN = 3'd4;
  localparam [2:0] RS_HOLD = 3'd5;
  localparam [2:0] RS_END = 3'd6;

  localparam [1:0] RUN_ROWS = 2'd0;
  localparam [1:0] RUN_COLS = 2'd1;
  localparam [1:0] RUN_COLS_INV = 2'd2;
  localparam [1:0] RUN_ROWS_INV = 2'd3;

  integer             i;

  // Frame settings and stripe geometry
  reg                 cfg_small;
  wire    [COL_W-1:0] width_last;
  wire    [COL_W-1:0] image_h;
  wire    [ROW_W-1:0] own_rows;
  wire    [ROW_W-1:0] margin;
  wire    [ROW_W-1:0] filled_rows;
  wire    [ROW_W-1:0] stripe_last_row;

  assign width_last = cfg_small ? 9'd255 : 9'd511;
  assign image_h = cfg_small ? 9'd144 : 9'd288;
  assign own_rows = cfg_small ? 5'd9 : 5'd18;
  assign margin = cfg_small ? 5'd2 : 5'd3;
  assign filled_rows = cfg_small ? 5'd13 : 5'd24;
  assign stripe_last_row = cfg_small ? 5'd15 : 5'd31;

  // Stripe sequence state
  reg  [      2:0] rs_state;
  reg  [      1:0] run;
  reg  [      5:0] stripe;
  wire [      3:0] stripe_k;
  wire             stripe_view;
  reg  [COL_W-1:0] stripe_top;
  wire [COL_W-1:0] stripe_need;
  reg              readout_busy;
  reg  [      3:0] readout_k;
  reg              readout_view;
  reg              readout_parity;
  wire             readout_last;
  wire             run_done;
  wire             feed_done;
  wire             s_idle;

  assign stripe_k = stripe[4:1];
  assign stripe_view = stripe[0];

  // Run shape: transforms and points
  wire [COL_W-1:0] run_points_last;
  wire [     10:0] run_xfers_last;
  wire [COL_W+1:0] flush_last;
  wire [      1:0] run_length;
  reg  [      1:0] fft_length;
  reg              fft_inverse;
  reg              fft_halve;
  wire             run_on_rows;

  assign run_on_rows = (run == RUN_ROWS) || (run == RUN_ROWS_INV);
  assign run_points_last = run_on_rows ? width_last : {4'd0, stripe_last_row};
  assign run_xfers_last = (run == RUN_ROWS) ? {5'd0, filled_rows, 1'b0} - 11'd1 :
      (run == RUN_ROWS_INV) ? {5'd0, own_rows, 1'b0} - 11'd1 : {1'b0, width_last, 1'b1};
  assign flush_last = {2'b00, run_points_last} + 11'd1 + FLUSH_EXTRA;
  assign run_length = run_on_rows ? (cfg_small ? LENGTH_256 : LENGTH_512) :
      (cfg_small ? LENGTH_16 : LENGTH_32);

  // Change the core's mode only with its clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_length  <= LENGTH_512;
      fft_inverse <= 1'b0;
      fft_halve   <= 1'b0;
    end else if (rs_state == RS_CLEAR) begin
      fft_length  <= run_length;
      fft_inverse <= (run == RUN_COLS_INV) || (run == RUN_ROWS_INV);
      fft_halve   <= (run != RUN_ROWS);
    end
  end

  // Stripe k starts once line min(kO + O + M, AH) - 1 of both views is in
  wire [COL_W-1:0] stripe_own_first;
  wire [COL_W+1:0] stripe_bottom;

  assign stripe_own_first = cfg_small ? {1'b0, stripe_k, 3'd0} + {5'd0, stripe_k} :
      {stripe_k, 4'd0} + {4'd0, stripe_k, 1'b0};
  assign stripe_bottom = {2'b00, stripe_own_first} + {6'd0, own_rows} + {6'd0, margin};

  assign stripe_need = (stripe_bottom > {2'b00, image_h}) ? image_h : stripe_bottom[COL_W-1:0];

  // Sequence the four runs of every stripe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state        <= RS_IDLE;
      run             <= RUN_ROWS;
      stripe          <= 6'd0;
      cfg_small       <= 1'b0;
      qs_busy         <= 1'b0;
      qs_done         <= 1'b0;
      stripe_top      <= {COL_W{1'b0}};
      ring_first_line <= {COL_W{1'b0}};
    end else begin
      qs_done <= 1'b0;
      case (rs_state)
        RS_IDLE: begin
          if (qs_start) begin
            rs_state        <= RS_WAIT;
            cfg_small       <= qs_small;
            stripe          <= 6'd0;
            run             <= RUN_ROWS;
            qs_busy         <= 1'b1;
            ring_first_line <= {COL_W{1'b0}};
          end
        end
        RS_WAIT: begin
          if (ring_lines >= stripe_need) begin
            rs_state   <= RS_CLEAR;
            run        <= RUN_ROWS;
            stripe_top <= stripe_own_first;
          end
        end
        RS_CLEAR: begin
          rs_state <= RS_FEED;
        end
        RS_FEED: begin
          if (feed_done) begin
            rs_state <= RS_DRAIN;
          end
        end
        RS_DRAIN: begin
          if (run_done && s_idle) begin
            if (run == RUN_ROWS && stripe_view) begin
              ring_first_line <= stripe_own_first + {4'd0, own_rows} - {4'd0, margin};
            end
            if (run == RUN_ROWS_INV) begin
              stripe   <= stripe + 1'b1;
              rs_state <= (stripe == STRIPE_LAST) ? RS_END : RS_WAIT;
            end else if (run == RUN_COLS_INV) begin
              run      <= RUN_ROWS_INV;
              rs_state <= RS_HOLD;
            end else begin
              run      <= run + 1'b1;
              rs_state <= RS_CLEAR;
            end
          end
        end
        RS_HOLD: begin
          if (!readout_busy) begin
            rs_state <= RS_CLEAR;
          end
        end
        RS_END: begin
          if (!readout_busy) begin
            rs_state <= RS_IDLE;
            qs_busy  <= 1'b0;
            qs_done  <= 1'b1;
          end
        end
        default: rs_state <= RS_IDLE;
      endcase
    end
  end

  // Feed counters: point, transform, then the flush
  reg              feed_active;
  reg              feed_flush;
  reg  [COL_W-1:0] feed_point;
  reg  [     10:0] feed_xfer;
  reg  [COL_W+1:0] feed_flush_count;
  wire             feed_last_point;
  wire             feed_last_xfer;

  assign feed_last_point = (feed_point == run_points_last);
  assign feed_last_xfer = (feed_xfer == run_xfers_last);
  assign feed_done = feed_flush && (feed_flush_count == flush_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active      <= 1'b0;
      feed_flush       <= 1'b0;
      feed_point       <= {COL_W{1'b0}};
      feed_xfer        <= 11'd0;
      feed_flush_count <= {(COL_W + 2) {1'b0}};
    end else if (rs_state == RS_CLEAR) begin
      feed_active      <= 1'b1;
      feed_flush       <= 1'b0;
      feed_point       <= {COL_W{1'b0}};
      feed_xfer        <= 11'd0;
      feed_flush_count <= {(COL_W + 2) {1'b0}};
    end else if (feed_active) begin
      if (!feed_flush) begin
        feed_point <= feed_last_point ? {COL_W{1'b0}} : feed_point + 1'b1;
        if (feed_last_point) begin
          feed_xfer <= feed_xfer + 1'b1;
          if (feed_last_xfer) begin
            feed_flush <= 1'b1;
          end
        end
      end else if (feed_done) begin
        feed_active <= 1'b0;
        feed_flush  <= 1'b0;
      end else begin
        feed_flush_count <= feed_flush_count + 1'b1;
      end
    end
  end

  // Read addresses for the feed
  wire                     feed_keep;
  wire                     feed_channel;
  wire        [ COL_W-1:0] feed_index;
  wire        [ ROW_W-1:0] feed_row;
  wire        [ COL_W-1:0] feed_col;
  wire signed [ COL_W+1:0] line_raw;
  wire        [ COL_W-1:0] line_mirror;
  wire        [   COL_W:0] line_mirror_high;
  wire                     feed_zero_row;
  wire                     feed_sobel;
  wire        [ADDR_W-1:0] sb_rd_addr;

  assign feed_keep = feed_active && !feed_flush;
  assign feed_channel = feed_xfer[0];
  assign feed_index = feed_xfer[COL_W:1];
  assign feed_row = (run == RUN_ROWS) ? feed_index[ROW_W-1:0] :
      (run == RUN_ROWS_INV) ? feed_index[ROW_W-1:0] + margin : feed_point[ROW_W-1:0];
  assign feed_col = run_on_rows ? feed_point : feed_index;
  assign line_raw = $signed(
      {2'b00, stripe_top}
  ) - $signed(
      {6'd0, margin}
  ) + $signed(
      {6'd0, feed_index[ROW_W-1:0]}
  );
  assign line_mirror_high = {image_h, 1'b0} - line_raw[COL_W:0] - 10'd1;
  assign line_mirror = (line_raw < 0) ? (-line_raw[COL_W-1:0] - 9'd1) : (line_raw >= $signed(
      {2'b00, image_h}
  )) ? line_mirror_high[COL_W-1:0] : line_raw[COL_W-1:0];
  assign feed_zero_row = (run == RUN_COLS) && (feed_point[ROW_W-1:0] >= filled_rows);
  assign feed_sobel = (run == RUN_ROWS) && !feed_channel &&
      ({1'b0, feed_index[ROW_W-1:0]} + 6'd1 >= {1'b0, margin}) &&
      (feed_index[ROW_W-1:0] <= margin + own_rows);

  assign ring_rd_en = feed_keep && (run == RUN_ROWS);
  assign ring_rd_addr = {stripe_view, line_mirror[ROW_W-1:0], feed_point};
  assign sb_rd_addr = {feed_row, feed_col};

  // Stage 1: read data arrive from the staged RAMs
  reg  [READ_LATENCY-1:0] f_valid_pipe;
  reg  [READ_LATENCY-1:0] f_keep_pipe;
  reg  [READ_LATENCY-1:0] f_sobel_pipe;
  reg  [READ_LATENCY-1:0] f_channel_pipe;
  reg  [READ_LATENCY-1:0] f_zero_pipe;
  wire                    f_valid_s1;
  wire                    f_keep_s1;
  wire                    f_channel_s1;
  wire                    f_zero_s1;
  wire                    f_sobel_s1;
  wire [      WORD_W-1:0] sb_rd_data0;
  wire [      WORD_W-1:0] sb_rd_data1;
  wire [             1:0] sb_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_pipe <= {READ_LATENCY{1'b0}};
      f_keep_pipe  <= {READ_LATENCY{1'b0}};
      f_sobel_pipe <= {READ_LATENCY{1'b0}};
    end else begin
      f_valid_pipe <= {f_valid_pipe[READ_LATENCY-2:0], feed_active && !feed_done};
      f_keep_pipe  <= {f_keep_pipe[READ_LATENCY-2:0], feed_keep};
      f_sobel_pipe <= {f_sobel_pipe[READ_LATENCY-2:0], feed_keep && feed_sobel};
    end
  end

  always @(posedge clk) begin
    f_channel_pipe <= {f_channel_pipe[READ_LATENCY-2:0], feed_channel};
    f_zero_pipe    <= {f_zero_pipe[READ_LATENCY-2:0], feed_zero_row || !feed_keep};
  end

  assign f_valid_s1   = f_valid_pipe[READ_LATENCY-1];
  assign f_keep_s1    = f_keep_pipe[READ_LATENCY-1];
  assign f_sobel_s1   = f_sobel_pipe[READ_LATENCY-1];
  assign f_channel_s1 = f_channel_pipe[READ_LATENCY-1];
  assign f_zero_s1    = f_zero_pipe[READ_LATENCY-1];

  // Stage 2: register the read data. The words come from across the macro
  // field, which leaves no room for the pixel arithmetic or a squarer.
  reg              f_valid_s2;
  reg              f_keep_s2;
  reg              f_channel_s2;
  reg              f_zero_s2;
  reg              f_sobel_s2;
  reg [      31:0] ring_data_s2;
  reg [WORD_W-1:0] sb_data0_s2;
  reg [WORD_W-1:0] sb_data1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_s2 <= 1'b0;
      f_keep_s2  <= 1'b0;
      f_sobel_s2 <= 1'b0;
    end else begin
      f_valid_s2 <= f_valid_s1;
      f_keep_s2  <= f_keep_s1;
      f_sobel_s2 <= f_sobel_s1;
    end
  end

  always @(posedge clk) begin
    f_channel_s2 <= f_channel_s1;
    f_zero_s2    <= f_zero_s1;
    ring_data_s2 <= ring_rd_data;
  end

  // Clear zeroed points as they are taken, so that no select sits in front of
  // the phase normalization's squarers
  always @(posedge clk) begin
    sb_data0_s2 <= f_zero_s1 ? {WORD_W{1'b0}} : sb_rd_data0;
    sb_data1_s2 <= f_zero_s1 ? {WORD_W{1'b0}} : sb_rd_data1;
  end

  // Quaternion channels of a pixel
  wire        [       7:0] pix_r;
  wire        [       7:0] pix_g;
  wire        [       7:0] pix_b;
  wire signed [       9:0] red_green;
  wire        [       8:0] red_green_abs;
  wire signed [DATA_W-1:0] chan0_im;
  wire signed [DATA_W-1:0] chan1_re;
  wire signed [DATA_W-1:0] chan1_im;

  assign pix_r = ring_data_s2[23:16];
  assign pix_g = ring_data_s2[15:8];
  assign pix_b = ring_data_s2[7:0];
  assign red_green = $signed({2'b00, pix_r}) - $signed({2'b00, pix_g});
  assign red_green_abs = red_green[9] ? -red_green[8:0] : red_green[8:0];
  assign chan0_im = 9 * red_green;
  assign chan1_re = 12 * $signed(
      {14'd0, pix_b}
  ) - 6 * $signed(
      {14'd0, pix_r}
  ) - 6 * $signed(
      {14'd0, pix_g}
  ) + 3 * $signed(
      {13'd0, red_green_abs}
  );
  assign chan1_im = 2 * ($signed(
      {14'd0, pix_r}
  ) + $signed(
      {14'd0, pix_g}
  ) + $signed(
      {14'd0, pix_b}
  ));

  // Phase spectrum for the column inverse run
  wire                         pn_valid;
  wire signed [    DATA_W-1:0] pn_a0;
  wire signed [    DATA_W-1:0] pn_b0;
  wire signed [    DATA_W-1:0] pn_a1;
  wire signed [    DATA_W-1:0] pn_b1;
  reg         [PN_LATENCY-1:0] pn_keep_pipe;
  reg         [PN_LATENCY-1:0] pn_channel_pipe;

  amv_phase_norm u_phase_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f_valid_s2 && (run == RUN_COLS_INV)),
      .in_a0    (sb_data0_s2[WORD_W-1:DATA_W]),
      .in_b0    (sb_data0_s2[DATA_W-1:0]),
      .in_a1    (sb_data1_s2[WORD_W-1:DATA_W]),
      .in_b1    (sb_data1_s2[DATA_W-1:0]),
      .out_valid(pn_valid),
      .out_a0   (pn_a0),
      .out_b0   (pn_b0),
      .out_a1   (pn_a1),
      .out_b1   (pn_b1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_keep_pipe <= {PN_LATENCY{1'b0}};
    end else begin
      pn_keep_pipe <= {pn_keep_pipe[PN_LATENCY-2:0], f_keep_s2};
    end
  end

  always @(posedge clk) begin
    pn_channel_pipe <= {pn_channel_pipe[PN_LATENCY-2:0], f_channel_s2};
  end

  // Stage 3: the point for the core, from the feed or the phase spectrum. One
  // register drives each core input, so that no select sits behind it.
  reg                     in_valid_s3;
  reg                     in_keep_s3;
  reg signed [DATA_W-1:0] in_re_s3;
  reg signed [DATA_W-1:0] in_im_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s3 <= 1'b0;
      in_keep_s3  <= 1'b0;
    end else begin
      in_valid_s3 <= pn_valid || (f_valid_s2 && (run != RUN_COLS_INV));
      in_keep_s3  <= pn_valid ? pn_keep_pipe[PN_LATENCY-1] : f_keep_s2;
    end
  end

  always @(posedge clk) begin
    if (pn_valid) begin
      in_re_s3 <= pn_channel_pipe[PN_LATENCY-1] ? pn_a1 : pn_a0;
      in_im_s3 <= pn_channel_pipe[PN_LATENCY-1] ? pn_b1 : pn_b0;
    end else if (f_zero_s2) begin
      in_re_s3 <= {DATA_W{1'b0}};
      in_im_s3 <= {DATA_W{1'b0}};
    end else if (run == RUN_ROWS) begin
      in_re_s3 <= f_channel_s2 ? chan1_re : {DATA_W{1'b0}};
      in_im_s3 <= f_channel_s2 ? chan1_im : chan0_im;
    end else if (f_channel_s2) begin
      in_re_s3 <= sb_data1_s2[WORD_W-1:DATA_W];
      in_im_s3 <= sb_data1_s2[DATA_W-1:0];
    end else begin
      in_re_s3 <= sb_data0_s2[WORD_W-1:DATA_W];
      in_im_s3 <= sb_data0_s2[DATA_W-1:0];
    end
  end

  // FFT core, always drained at once
  wire                     fft_in_valid;
  wire                     fft_in_ready;
  wire                     fft_out_valid;
  wire signed [DATA_W-1:0] fft_out_re;
  wire signed [DATA_W-1:0] fft_out_im;

  assign fft_in_valid = in_valid_s3;

  amv_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .fft_clear  (rs_state == RS_CLEAR),
      .fft_length (fft_length),
      .fft_inverse(fft_inverse),
      .fft_halve  (fft_halve),
      .in_valid   (fft_in_valid),
      .in_ready   (fft_in_ready),
      .in_keep    (in_keep_s3),
      .in_re      (in_re_s3),
      .in_im      (in_im_s3),
      .out_valid  (fft_out_valid),
      .out_ready  (1'b1),
      .out_re     (fft_out_re),
      .out_im     (fft_out_im)
  );

  // Output counters and the bit-reversed bin
  reg  [ COL_W-1:0] out_point;
  reg  [      10:0] out_xfer;
  reg               out_all;
  wire [ COL_W-1:0] out_reversed;
  wire [ COL_W-1:0] out_bin;
  wire              out_channel;
  wire [ COL_W-1:0] out_index;
  wire [ADDR_W-1:0] sb_wr_addr;
  wire              sb_wr_en;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < COL_W; bit_index = bit_index + 1) begin : g_reverse
      assign out_reversed[bit_index] = out_point[COL_W-1-bit_index];
    end
  endgenerate

  assign out_bin = (fft_length == LENGTH_512) ? out_reversed :
      (fft_length == LENGTH_256) ? {1'b0, out_reversed[COL_W-1:1]} :
      (fft_length == LENGTH_32) ? {4'd0, out_reversed[COL_W-1:4]} : {5'd0, out_reversed[COL_W-1:5]};
  assign out_channel = out_xfer[0];
  assign out_index = out_xfer[COL_W:1];
  assign sb_wr_addr = (run == RUN_ROWS) ? {out_index[ROW_W-1:0], out_bin} :
      {out_bin[ROW_W-1:0], out_index};
  assign sb_wr_en = fft_out_valid && (run != RUN_ROWS_INV);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_point <= {COL_W{1'b0}};
      out_xfer  <= 11'd0;
      out_all   <= 1'b0;
    end else if (rs_state == RS_CLEAR) begin
      out_point <= {COL_W{1'b0}};
      out_xfer  <= 11'd0;
      out_all   <= 1'b0;
    end else if (fft_out_valid) begin
      if (out_point == run_points_last) begin
        out_point <= {COL_W{1'b0}};
        out_xfer  <= out_xfer + 1'b1;
        if (out_xfer == run_xfers_last) begin
          out_all <= 1'b1;
        end
      end else begin
        out_point <= out_point + 1'b1;
      end
    end
  end

  assign run_done = out_all && !feed_active;

  // Stripe buffer, one RAM per channel
  amv_ram_tree #(
      .WIDTH      (WORD_W),
      .DEPTH      (1 << ADDR_W),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(AMV_SAL_GROUP_DEPTH),
      .LEVELS     (AMV_SAL_LEVELS)
  ) u_stripe0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (sb_wr_en && !out_channel),
      .wr_addr (sb_wr_addr),
      .wr_data ({fft_out_re, fft_out_im}),
      .rd_en   (feed_active && (run != RUN_ROWS)),
      .rd_addr (sb_rd_addr),
      .rd_data (sb_rd_data0),
      .rd_valid(sb_rd_valid[0])
  );

  amv_ram_tree #(
      .WIDTH      (WORD_W),
      .DEPTH      (1 << ADDR_W),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(AMV_SAL_GROUP_DEPTH),
      .LEVELS     (AMV_SAL_LEVELS)
  ) u_stripe1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (sb_wr_en && out_channel),
      .wr_addr (sb_wr_addr),
      .wr_data ({fft_out_re, fft_out_im}),
      .rd_en   (feed_active && (run != RUN_ROWS)),
      .rd_addr (sb_rd_addr),
      .rd_data (sb_rd_data1),
      .rd_valid(sb_rd_valid[1])
  );

  // Keep channel 0 of the row inverse run until channel 1 of the same bin comes out
  wire                    x0_write;
  wire                    x0_read;
  wire       [WORD_W-1:0] x0_data;
  reg                     sq_valid_s1;
  reg        [ADDR_W-1:0] sq_addr_s1;
  reg signed [DATA_W-1:0] sq_re_s1;
  reg signed [DATA_W-1:0] sq_im_s1;
  reg        [WORD_W-1:0] x0_data_s2;
  reg signed [DATA_W-1:0] sq_re_s2;
  reg signed [DATA_W-1:0] sq_im_s2;

  assign x0_write = fft_out_valid && (run == RUN_ROWS_INV) && !out_channel;
  assign x0_read  = fft_out_valid && (run == RUN_ROWS_INV) && out_channel;

  amv_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (512),
      .ADDR_W(COL_W)
  ) u_row_x0 (
      .clk    (clk),
      .wr_en  (x0_write),
      .wr_addr(out_point),
      .wr_data({fft_out_re, fft_out_im}),
      .rd_en  (x0_read),
      .rd_addr(out_point),
      .rd_data(x0_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_s1 <= 1'b0;
    end else begin
      sq_valid_s1 <= x0_read;
    end
  end

  always @(posedge clk) begin
    sq_addr_s1 <= {out_index[ROW_W-1:0], out_bin};
    sq_re_s1   <= fft_out_re;
    sq_im_s1   <= fft_out_im;
  end

  // Register channel 0 from its RAM and channel 1 beside it before the squarers
  always @(posedge clk) begin
    x0_data_s2 <= x0_data;
    sq_re_s2   <= sq_re_s1;
    sq_im_s2   <= sq_im_s1;
  end

  // Squared magnitude of both channels, shifted by 32 - n
  wire signed [WORD_W-1:0] square[0:3];
  wire signed [DATA_W-1:0] square_in[0:3];
  reg [S_LATENCY-2:0] sq_valid_pipe;
  reg [ADDR_W-1:0] sq_addr_pipe[0:S_LATENCY-2];
  reg [WORD_W-1:0] sq_pair_lo_s5;
  reg [WORD_W-1:0] sq_pair_hi_s5;
  reg [WORD_W:0] sq_total_s6;
  reg [SAL_W-1:0] sal_s7;
  wire [WORD_W:0] sq_shifted;

  assign square_in[0] = x0_data_s2[WORD_W-1:DATA_W];
  assign square_in[1] = x0_data_s2[DATA_W-1:0];
  assign square_in[2] = sq_re_s2;
  assign square_in[3] = sq_im_s2;

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_square
      amv_sal_mul #(
          .A_W  (DATA_W),
          .B_W  (DATA_W),
          .LOW_W(11)
      ) u_square (
          .clk    (clk),
          .en     (1'b1),
          .a      (square_in[p]),
          .b      (square_in[p]),
          .product(square[p])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_pipe <= {(S_LATENCY - 1) {1'b0}};
    end else begin
      sq_valid_pipe <= {sq_valid_pipe[S_LATENCY-3:0], sq_valid_s1};
    end
  end

  always @(posedge clk) begin
    sq_addr_pipe[0] <= sq_addr_s1;
    for (i = 1; i < S_LATENCY - 1; i = i + 1) begin
      sq_addr_pipe[i] <= sq_addr_pipe[i-1];
    end
    sq_pair_lo_s5 <= square[0] + square[1];
    sq_pair_hi_s5 <= square[2] + square[3];
    sq_total_s6   <= {1'b0, sq_pair_lo_s5} + {1'b0, sq_pair_hi_s5};
    sal_s7        <= (|sq_shifted[WORD_W:SAL_W]) ? {SAL_W{1'b1}} : sq_shifted[SAL_W-1:0];
  end

  assign sq_shifted = cfg_small ? sq_total_s6 >> 20 : sq_total_s6 >> 18;
  assign s_idle = !sq_valid_s1 && !(|sq_valid_pipe);

  // Saliency of the own rows, single buffered behind the readout
  wire [ADDR_W-1:0] sal_wr_addr;
  wire [ADDR_W-1:0] ro_addr;
  wire              ro_read;
  wire [ SAL_W-1:0] ro_sal;
  wire              ro_valid;

  assign sal_wr_addr = sq_addr_pipe[S_LATENCY-2];

  amv_ram_tree #(
      .WIDTH      (SAL_W),
      .DEPTH      (OWN_DEPTH),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(AMV_SAL_GROUP_DEPTH),
      .LEVELS     (AMV_SAL_LEVELS)
  ) u_saliency (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (sq_valid_pipe[S_LATENCY-2]),
      .wr_addr (sal_wr_addr),
      .wr_data (sal_s7),
      .rd_en   (ro_read),
      .rd_addr (ro_addr),
      .rd_data (ro_sal),
      .rd_valid(ro_valid)
  );

  // Sobel on the luma of stripe rows M - 1 to M + O during the row run
  wire              sobel_in_ready;
  wire              sobel_out_valid;
  wire [EDGE_W-1:0] sobel_edge;
  reg  [ COL_W-1:0] edge_col;
  reg  [ ROW_W-1:0] edge_row;
  reg               edge_parity;
  wire [EDGE_W-1:0] ro_edge_bank    [0:1];
  wire [       1:0] ro_edge_valid;

  amv_sobel u_sobel (
      .clk        (clk),
      .rst_n      (rst_n),
      .sobel_clear(rs_state == RS_CLEAR),
      .sobel_width(cfg_small ? 10'd256 : 10'd512),
      .in_valid   (f_sobel_s2),
      .in_ready   (sobel_in_ready),
      .in_luma    (ring_data_s2[31:24]),
      .out_valid  (sobel_out_valid),
      .out_ready  (1'b1),
      .out_edge   (sobel_edge)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_col    <= {COL_W{1'b0}};
      edge_row    <= {ROW_W{1'b0}};
      edge_parity <= 1'b0;
    end else if (rs_state == RS_IDLE) begin
      edge_col    <= {COL_W{1'b0}};
      edge_row    <= {ROW_W{1'b0}};
      edge_parity <= 1'b0;
    end else if (rs_state == RS_CLEAR && run == RUN_ROWS) begin
      edge_col    <= {COL_W{1'b0}};
      edge_row    <= {ROW_W{1'b0}};
      edge_parity <= stripe[0];
    end else if (sobel_out_valid) begin
      if (edge_col == width_last) begin
        edge_col <= {COL_W{1'b0}};
        edge_row <= edge_row + 1'b1;
      end else begin
        edge_col <= edge_col + 1'b1;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_edge
      amv_ram_tree #(
          .WIDTH      (EDGE_W),
          .DEPTH      (OWN_DEPTH),
          .ADDR_W     (ADDR_W),
          .GROUP_DEPTH(AMV_SAL_GROUP_DEPTH),
          .LEVELS     (AMV_SAL_LEVELS)
      ) u_edge (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_en   (sobel_out_valid && (edge_parity == bank)),
          .wr_addr ({edge_row, edge_col}),
          .wr_data (sobel_edge),
          .rd_en   (ro_read),
          .rd_addr (ro_addr),
          .rd_data (ro_edge_bank[bank]),
          .rd_valid(ro_edge_valid[bank])
      );
    end
  endgenerate

  // Readout of extended rows: four mirrored rows before stripe 0 and after stripe 15
  reg  [       ROW_W-1:0] ro_step;
  reg  [         COL_W:0] ro_point;
  wire [       ROW_W-1:0] ro_steps_last;
  wire [       ROW_W-1:0] ro_own_step;
  wire [       ROW_W-1:0] ro_row;
  wire [       COL_W-1:0] ro_col;
  wire [         COL_W:0] ro_point_last;
  wire [             3:0] ro_fifo_level;
  wire                    ro_fifo_ready;
  reg  [             2:0] ro_in_flight;
  reg  [READ_LATENCY-1:0] ro_view_pipe;
  reg  [READ_LATENCY-1:0] ro_parity_pipe;
  wire                    ro_view_out;
  wire                    ro_parity_out;
  wire [            33:0] ro_fifo_out;

  assign ro_steps_last = own_rows - 5'd1 + ((readout_k == 4'd0) ? 5'd4 : 5'd0) +
      ((readout_k == 4'd15) ? 5'd4 : 5'd0);
  assign ro_own_step = (readout_k == 4'd0) ? ro_step - 5'd4 : ro_step;
  assign ro_row = (readout_k == 4'd0 && ro_step < 5'd4) ? 5'd3 - ro_step :
      (ro_own_step >= own_rows) ? own_rows + own_rows - ro_own_step - 5'd1 : ro_own_step;
  assign ro_point_last = {1'b0, width_last} + 10'd8;
  assign ro_col = (ro_point < 10'd4) ? 9'd3 - ro_point[COL_W-1:0] :
      (ro_point > {1'b0, width_last} + 10'd4) ?
      width_last + width_last + 9'd5 - ro_point[COL_W-1:0] : ro_point[COL_W-1:0] - 9'd4;
  assign ro_addr = {ro_row, ro_col};
  // Read only while the FIFO has room for every read in flight
  assign ro_read = readout_busy && ({1'b0, ro_fifo_level} + {2'b00, ro_in_flight} < 5'd8);
  assign readout_last = (ro_step == ro_steps_last) && (ro_point == ro_point_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_busy   <= 1'b0;
      readout_k      <= 4'd0;
      readout_view   <= 1'b0;
      readout_parity <= 1'b0;
      ro_step        <= {ROW_W{1'b0}};
      ro_point       <= {(COL_W + 1) {1'b0}};
      ro_in_flight   <= 3'd0;
    end else begin
      if (ro_read && !ro_valid) begin
        ro_in_flight <= ro_in_flight + 1'b1;
      end else if (!ro_read && ro_valid) begin
        ro_in_flight <= ro_in_flight - 1'b1;
      end
      if (rs_state == RS_DRAIN && run == RUN_ROWS_INV && run_done && s_idle) begin
        readout_busy   <= 1'b1;
        readout_k      <= stripe_k;
        readout_view   <= stripe_view;
        readout_parity <= stripe[0];
        ro_step        <= {ROW_W{1'b0}};
        ro_point       <= {(COL_W + 1) {1'b0}};
      end else if (ro_read) begin
        if (ro_point == ro_point_last) begin
          ro_point <= {(COL_W + 1) {1'b0}};
          ro_step  <= ro_step + 1'b1;
        end else begin
          ro_point <= ro_point + 1'b1;
        end
        if (readout_last) begin
          readout_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    ro_view_pipe   <= {ro_view_pipe[READ_LATENCY-2:0], readout_view};
    ro_parity_pipe <= {ro_parity_pipe[READ_LATENCY-2:0], readout_parity};
  end

  assign ro_view_out   = ro_view_pipe[READ_LATENCY-1];
  assign ro_parity_out = ro_parity_pipe[READ_LATENCY-1];

  amv_sync_fifo #(
      .WIDTH (1 + SAL_W + EDGE_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_readout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ro_valid),
      .in_ready (ro_fifo_ready),
      .in_data  ({ro_view_out, ro_sal, ro_edge_bank[ro_parity_out]}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (ro_fifo_out),
      .level    (ro_fifo_level)
  );

  assign out_view  = ro_fifo_out[SAL_W+EDGE_W];
  assign out_value = ro_fifo_out[SAL_W+EDGE_W-1:EDGE_W];
  assign out_edge  = ro_fifo_out[EDGE_W-1:0];

  wire unused_qft;
  assign unused_qft = ^{fft_in_ready, sb_rd_valid, ro_edge_valid, sobel_in_ready, ro_fifo_ready, line_mirror[COL_W-1:ROW_W],
                       line_mirror_high[COL_W]};

endmodule
