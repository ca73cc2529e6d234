// Non-maximum suppression and threshold
module amv_nms (
    clk,
    rst_n,
    en,
    cfg_threshold,
    in_valid,
    in_x,
    in_y,
    in_view,
    in_score,
    out_valid,
    out_x,
    out_y,
    out_view,
    out_score
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire [AMV_FEAT_SCORE_W-1:0] cfg_threshold;
  input wire in_valid;
  input wire [AMV_ANA_X_W-1:0] in_x;
  input wire [AMV_ANA_Y_W-1:0] in_y;
  input wire in_view;
  input wire [AMV_FEAT_SCORE_W-1:0] in_score;
  output wire out_valid;
  output wire [AMV_ANA_X_W-1:0] out_x;
  output wire [AMV_ANA_Y_W-1:0] out_y;
  output wire out_view;
  output wire [AMV_FEAT_SCORE_W-1:0] out_score;

  // Beat pipeline: score of (x - 2, y - 2) in, kept score of (x - 7, y - 7) out
  localparam integer LATENCY = 4;
  localparam integer POS_W = 19;
  localparam integer SCORE_W = 16;
  localparam integer LINE_ADDR_W = 10;
  localparam integer DELAY_ADDR_W = 12;
  localparam integer SHIFT = 4;

  integer                 stage;

  reg     [    LATENCY:1] valid_s;
  reg     [    POS_W-1:0] pos_s         [1:LATENCY];
  reg     [  SCORE_W-1:0] score_s1;
  reg     [  SCORE_W-1:0] mid_prev      [      1:2];
  reg     [  SCORE_W-1:0] top_prev      [      1:2];
  reg     [  SCORE_W-1:0] bottom_prev   [      1:2];
  reg     [  SCORE_W-1:0] kept_s2;
  reg     [  SCORE_W-1:0] kept_s3;
  reg     [  SCORE_W-1:0] column_delay  [  1:SHIFT];
  reg     [  SCORE_W-1:0] kept_s4;

  wire    [2*SCORE_W-1:0] line_rd_data;
  wire    [  SCORE_W-1:0] delay_rd_data;
  wire    [  SCORE_W-1:0] top;
  wire    [  SCORE_W-1:0] mid;
  wire    [  SCORE_W-1:0] centre;
  wire                    earlier_below;
  wire                    later_below;
  wire                    keep;

  // Carry valid and position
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
      score_s1 <= in_score;
      for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
        pos_s[stage] <= pos_s[stage-1];
      end
    end
  end

  // Two score lines per view, the older in the upper half
  amv_ram_1r1w #(
      .WIDTH (2 * SCORE_W),
      .DEPTH (1 << LINE_ADDR_W),
      .ADDR_W(LINE_ADDR_W)
  ) u_score_lines (
      .clk    (clk),
      .wr_en  (en & valid_s[1]),
      .wr_addr({pos_s[1][18], pos_s[1][8:0]}),
      .wr_data({line_rd_data[SCORE_W-1:0], score_s1}),
      .rd_en  (en & in_valid),
      .rd_addr({in_view, in_x}),
      .rd_data(line_rd_data)
  );

  assign top = line_rd_data[2*SCORE_W-1:SCORE_W];
  assign mid = line_rd_data[SCORE_W-1:0];
  assign centre = mid_prev[1];

  // Shift the 3 x 3 window along the line
  always @(posedge clk) begin
    if (en && valid_s[1]) begin
      top_prev[1] <= top;
      mid_prev[1] <= mid;
      bottom_prev[1] <= score_s1;
      top_prev[2] <= top_prev[1];
      mid_prev[2] <= mid_prev[1];
      bottom_prev[2] <= bottom_prev[1];
    end
  end

  // Strict against earlier neighbours, equal allowed against later ones
  assign earlier_below = (centre > top_prev[2]) && (centre > top_prev[1]) && (centre > top) &&
                         (centre > mid_prev[2]);
  assign later_below = (centre >= mid) && (centre >= bottom_prev[2]) &&
                       (centre >= bottom_prev[1]) && (centre >= score_s1);
  assign keep = (centre > cfg_threshold) && earlier_below && later_below;

  always @(posedge clk) begin
    if (en) begin
      kept_s2 <= keep ? centre : {SCORE_W{1'b0}};
      kept_s3 <= kept_s2;
    end
  end

  // Delay by four lines of the same view
  amv_ram_1r1w #(
      .WIDTH (SCORE_W),
      .DEPTH (1 << DELAY_ADDR_W),
      .ADDR_W(DELAY_ADDR_W)
  ) u_line_delay (
      .clk    (clk),
      .wr_en  (en & valid_s[3]),
      .wr_addr({pos_s[3][18], pos_s[3][10:9], pos_s[3][8:0]}),
      .wr_data(kept_s3),
      .rd_en  (en & valid_s[2]),
      .rd_addr({pos_s[2][18], pos_s[2][10:9], pos_s[2][8:0]}),
      .rd_data(delay_rd_data)
  );

  // Delay by four columns
  always @(posedge clk) begin
    if (en && valid_s[3]) begin
      column_delay[1] <= delay_rd_data;
      for (stage = 2; stage <= SHIFT; stage = stage + 1) begin
        column_delay[stage] <= column_delay[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      kept_s4 <= column_delay[SHIFT];
    end
  end

  assign out_valid = valid_s[LATENCY];
  assign out_x = pos_s[LATENCY][8:0];
  assign out_y = pos_s[LATENCY][17:9];
  assign out_view = pos_s[LATENCY][18];
  assign out_score = kept_s4;

endmodule
