// Harris corner score
module amv_corner (
    clk,
    rst_n,
    en,
    cfg_width,
    cfg_height,
    in_valid,
    in_x,
    in_y,
    in_view,
    in_column,
    out_valid,
    out_x,
    out_y,
    out_view,
    out_score
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam integer COLUMN_LINES = 5;

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire [AMV_ANA_SIZE_W-1:0] cfg_width;
  input wire [AMV_ANA_SIZE_W-1:0] cfg_height;
  input wire in_valid;
  input wire [AMV_ANA_X_W-1:0] in_x;
  input wire [AMV_ANA_Y_W-1:0] in_y;
  input wire in_view;
  input wire [COLUMN_LINES*AMV_LUMA_W-1:0] in_column;
  output wire out_valid;
  output wire [AMV_ANA_X_W-1:0] out_x;
  output wire [AMV_ANA_Y_W-1:0] out_y;
  output wire out_view;
  output wire [AMV_FEAT_SCORE_W-1:0] out_score;

  // Beat pipeline: column in, score of (x - 2, y - 2) after LATENCY beats
  localparam integer LATENCY = 10;
  localparam integer POS_W = 19;
  localparam integer LUMA_W = 8;
  localparam integer GRAD_W = 9;
  localparam integer PROD_W = 18;
  localparam integer COLSUM_W = 20;
  localparam integer SUM_W = 21;
  localparam integer TERM_W = 17;
  localparam integer WIDE_W = 36;
  localparam integer SCORE_W = 16;
  localparam integer SCORE_SHIFT = 10;

  integer                    stage;
  integer                    row;

  reg         [   LATENCY:1] valid_s;
  reg         [   POS_W-1:0] pos_s       [1:LATENCY];
  reg         [   LATENCY:1] inside_s;

  reg         [  LUMA_W-1:0] luma_prev1  [      0:4];
  reg         [  LUMA_W-1:0] luma_prev2  [      0:4];
  reg signed  [  GRAD_W-1:0] gx_s1       [      0:2];
  reg signed  [  GRAD_W-1:0] gy_s1       [      0:2];
  reg signed  [  PROD_W-1:0] xx_s2       [      0:2];
  reg signed  [  PROD_W-1:0] yy_s2       [      0:2];
  reg signed  [  PROD_W-1:0] xy_s2       [      0:2];
  reg signed  [COLSUM_W-1:0] cxx_s3;
  reg signed  [COLSUM_W-1:0] cyy_s3;
  reg signed  [COLSUM_W-1:0] cxy_s3;
  reg signed  [COLSUM_W-1:0] cxx_prev    [      1:2];
  reg signed  [COLSUM_W-1:0] cyy_prev    [      1:2];
  reg signed  [COLSUM_W-1:0] cxy_prev    [      1:2];
  reg         [  TERM_W-1:0] a_s4;
  reg         [  TERM_W-1:0] b_s4;
  reg         [  TERM_W-1:0] c_s4;
  reg         [    TERM_W:0] sum_s5;
  reg signed  [  WIDE_W-1:0] det_s8;
  reg signed  [  WIDE_W-1:0] trace_s8;
  reg signed  [  WIDE_W-1:0] response_s9;
  reg         [ SCORE_W-1:0] score_s10;

  wire        [  LUMA_W-1:0] luma        [      0:4];
  // The score rule shifts out the low four bits of these
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   SUM_W-1:0] sxx;
  wire signed [   SUM_W-1:0] syy;
  wire signed [   SUM_W-1:0] sxy;
  wire        [2*TERM_W-1:0] ab_s6;
  wire        [2*TERM_W-1:0] cc_s6;
  wire        [2*TERM_W+1:0] ss_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [2*TERM_W-1:0] ab_s7;
  reg         [2*TERM_W-1:0] cc_s7;
  wire                       x_inside;
  wire                       y_inside;

  genvar lane;

  function automatic [COLSUM_W-1:0] widen_product;
    input [PROD_W-1:0] value;
    begin
      widen_product = {{(COLSUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function automatic [SUM_W-1:0] widen_column;
    input [COLSUM_W-1:0] value;
    begin
      widen_column = {{(SUM_W - COLSUM_W) {value[COLSUM_W-1]}}, value};
    end
  endfunction

  // Unpack the column, row 4 is the newest line
  generate
    for (lane = 0; lane < 5; lane = lane + 1) begin : g_luma
      assign luma[lane] = in_column[lane*LUMA_W+:LUMA_W];
    end
  endgenerate

  // Mark interior score positions, x - 2 and y - 2 in 8 .. size - 9
  assign x_inside = (in_x >= 9'd10) && ({1'b0, in_x} + 10'd7 <= cfg_width);
  assign y_inside = (in_y >= 9'd10) && ({1'b0, in_y} + 10'd7 <= cfg_height);

  // Carry valid, position and the interior flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {LATENCY{1'b0}};
    end else if (en) begin
      valid_s <= {valid_s[LATENCY-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      pos_s[1] <= {in_view, in_y, in_x};
      inside_s[1] <= x_inside & y_inside;
      for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
        pos_s[stage] <= pos_s[stage-1];
        inside_s[stage] <= inside_s[stage-1];
      end
    end
  end

  // Keep the two previous columns of the line
  always @(posedge clk) begin
    if (en && in_valid) begin
      for (row = 0; row < 5; row = row + 1) begin
        luma_prev1[row] <= luma[row];
        luma_prev2[row] <= luma_prev1[row];
      end
    end
  end

  // Gradients of column x - 1 on lines y - 3 .. y - 1
  always @(posedge clk) begin
    if (en) begin
      for (row = 0; row < 3; row = row + 1) begin
        gx_s1[row] <= $signed({1'b0, luma[row+1]}) - $signed({1'b0, luma_prev2[row+1]});
        gy_s1[row] <= $signed({1'b0, luma_prev1[row+2]}) - $signed({1'b0, luma_prev1[row]});
      end
    end
  end

  // Products
  always @(posedge clk) begin
    if (en) begin
      for (row = 0; row < 3; row = row + 1) begin
        xx_s2[row] <= gx_s1[row] * gx_s1[row];
        yy_s2[row] <= gy_s1[row] * gy_s1[row];
        xy_s2[row] <= gx_s1[row] * gy_s1[row];
      end
    end
  end

  // Column sums
  always @(posedge clk) begin
    if (en) begin
      cxx_s3 <= widen_product(xx_s2[0]) + widen_product(xx_s2[1]) + widen_product(xx_s2[2]);
      cyy_s3 <= widen_product(yy_s2[0]) + widen_product(yy_s2[1]) + widen_product(yy_s2[2]);
      cxy_s3 <= widen_product(xy_s2[0]) + widen_product(xy_s2[1]) + widen_product(xy_s2[2]);
    end
  end

  always @(posedge clk) begin
    if (en && valid_s[3]) begin
      cxx_prev[1] <= cxx_s3;
      cyy_prev[1] <= cyy_s3;
      cxy_prev[1] <= cxy_s3;
      cxx_prev[2] <= cxx_prev[1];
      cyy_prev[2] <= cyy_prev[1];
      cxy_prev[2] <= cxy_prev[1];
    end
  end

  // Window sums scaled down by 16
  assign sxx = widen_column(cxx_s3) + widen_column(cxx_prev[1]) + widen_column(cxx_prev[2]);
  assign syy = widen_column(cyy_s3) + widen_column(cyy_prev[1]) + widen_column(cyy_prev[2]);
  assign sxy = widen_column(cxy_s3) + widen_column(cxy_prev[1]) + widen_column(cxy_prev[2]);

  always @(posedge clk) begin
    if (en) begin
      a_s4 <= sxx[TERM_W+3:4];
      b_s4 <= syy[TERM_W+3:4];
      c_s4 <= sxy[TERM_W+3:4];
    end
  end

  // Determinant and trace terms
  amv_feat_mul #(
      .A_W   (TERM_W),
      .B_W   (TERM_W),
      .SIGNED(0)
  ) u_mul_ab (
      .clk    (clk),
      .en     (en),
      .a      (a_s4),
      .b      (b_s4),
      .product(ab_s6)
  );

  amv_feat_mul #(
      .A_W   (TERM_W),
      .B_W   (TERM_W),
      .SIGNED(1)
  ) u_mul_cc (
      .clk    (clk),
      .en     (en),
      .a      (c_s4),
      .b      (c_s4),
      .product(cc_s6)
  );

  always @(posedge clk) begin
    if (en) begin
      sum_s5 <= {1'b0, a_s4} + {1'b0, b_s4};
      ab_s7  <= ab_s6;
      cc_s7  <= cc_s6;
    end
  end

  amv_feat_mul #(
      .A_W   (TERM_W + 1),
      .B_W   (TERM_W + 1),
      .SIGNED(0)
  ) u_mul_ss (
      .clk    (clk),
      .en     (en),
      .a      (sum_s5),
      .b      (sum_s5),
      .product(ss_s7)
  );

  always @(posedge clk) begin
    if (en) begin
      det_s8   <= $signed({2'b00, ab_s7}) - $signed({2'b00, cc_s7});
      trace_s8 <= $signed({4'b0000, ss_s7[2*TERM_W+1:4]});
    end
  end

  always @(posedge clk) begin
    if (en) begin
      response_s9 <= det_s8 - trace_s8;
    end
  end

  // Clamp the response to the score range
  always @(posedge clk) begin
    if (en) begin
      if (!inside_s[9] || response_s9 <= 0) begin
        score_s10 <= {SCORE_W{1'b0}};
      end else if (|response_s9[WIDE_W-1:SCORE_W+SCORE_SHIFT]) begin
        score_s10 <= {SCORE_W{1'b1}};
      end else begin
        score_s10 <= response_s9[SCORE_W+SCORE_SHIFT-1:SCORE_SHIFT];
      end
    end
  end

  assign out_valid = valid_s[LATENCY];
  assign out_x = pos_s[LATENCY][8:0];
  assign out_y = pos_s[LATENCY][17:9];
  assign out_view = pos_s[LATENCY][18];
  assign out_score = score_s10;

endmodule
