// Scene-cut detector
module amv_scene_cut (
    clk,
    rst_n,
    cfg_view_w,
    cfg_view_h,
    cfg_grid_cols,
    cfg_grid_rows,
    cfg_threshold,
    thumb_valid,
    thumb_ready,
    thumb_data,
    thumb_end,
    cut_abort,
    cut_done,
    cut_flag
);

  localparam integer VIEW_W = 11;
  localparam integer COL_W = 8;
  localparam integer ROW_W = 7;
  localparam integer LUMA_W = 8;
  localparam integer THRESHOLD_W = 16;
  localparam integer THUMB_W = 23;
  localparam integer THUMB_LUMA_LSB = 0;
  localparam integer THUMB_COL_LSB = 8;
  localparam integer THUMB_ROW_LSB = 16;
  localparam integer MAX_COLS = 192;
  localparam integer MAX_ROWS = 108;
  localparam integer DEPTH = MAX_COLS * MAX_ROWS;
  localparam integer ADDR_W = 15;
  localparam integer TERM_W = LUMA_W + 10;
  localparam integer SUM_W = 32;
  localparam integer COUNT_W = 15;
  localparam integer KEY_W = 2 * VIEW_W + COL_W + ROW_W;
  localparam integer END_DELAY = 4;

  input wire clk;
  input wire rst_n;
  input wire [VIEW_W-1:0] cfg_view_w;
  input wire [VIEW_W-1:0] cfg_view_h;
  input wire [COL_W-1:0] cfg_grid_cols;
  input wire [ROW_W-1:0] cfg_grid_rows;
  input wire [THRESHOLD_W-1:0] cfg_threshold;
  input wire thumb_valid;
  output wire thumb_ready;
  input wire [THUMB_W-1:0] thumb_data;
  input wire thumb_end;
  input wire cut_abort;
  output reg cut_done;
  output reg cut_flag;

  reg run;
  wire take;
  wire [COL_W-1:0] in_col;
  wire [ROW_W-1:0] in_row;
  wire [ADDR_W-1:0] in_addr;

  reg valid_s1;
  reg [LUMA_W-1:0] luma_s1;
  reg [ADDR_W-1:0] addr_s1;
  reg valid_s2;
  reg [LUMA_W-1:0] luma_s2;
  wire [LUMA_W-1:0] previous_s2;
  wire [LUMA_W-1:0] difference_s2;
  reg valid_s3;
  reg signed [TERM_W-1:0] term_s3;
  reg [END_DELAY-1:0] end_delay;
  wire end_s4;

  reg signed [SUM_W-1:0] excess;
  reg [COUNT_W-1:0] samples;
  wire signed [SUM_W-1:0] term_wide_s3;
  wire [KEY_W-1:0] key;
  reg [KEY_W-1:0] stored_key;
  reg [COUNT_W-1:0] stored_samples;
  reg stored_valid;
  wire comparable;

  // Take a sample every cycle once out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  assign thumb_ready = run;
  assign take = thumb_valid & run;
  assign in_col = thumb_data[THUMB_COL_LSB+:COL_W];
  assign in_row = thumb_data[THUMB_ROW_LSB+:ROW_W];
  assign in_addr = {1'b0, in_row, 7'd0} + {2'b00, in_row, 6'd0} + {{(ADDR_W - COL_W) {1'b0}}, in_col};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    luma_s1 <= thumb_data[THUMB_LUMA_LSB+:LUMA_W];
    addr_s1 <= in_addr;
    luma_s2 <= luma_s1;
  end

  // Swap the new sample for the previous frame's in one access
  amv_ram_1r1w #(
      .WIDTH (LUMA_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_thumbnail (
      .clk    (clk),
      .wr_en  (valid_s1),
      .wr_addr(addr_s1),
      .wr_data(luma_s1),
      .rd_en  (valid_s1),
      .rd_addr(addr_s1),
      .rd_data(previous_s2)
  );

  // Compare 256 |difference| with the threshold sample by sample, so that the
  // sign of the sum says whether the mean exceeds it
  assign difference_s2 = (luma_s2 > previous_s2) ? luma_s2 - previous_s2 : previous_s2 - luma_s2;

  always @(posedge clk) begin
    term_s3 <= $signed({2'b00, difference_s2, 8'd0}) - $signed({2'b00, cfg_threshold});
  end

  assign term_wide_s3 = {{(SUM_W - TERM_W) {term_s3[TERM_W-1]}}, term_s3};

  // Delay the end of the thumbnail past the last sample's sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_delay <= {END_DELAY{1'b0}};
    end else if (cut_abort) begin
      end_delay <= {END_DELAY{1'b0}};
    end else begin
      end_delay <= {end_delay[END_DELAY-2:0], thumb_end};
    end
  end

  assign end_s4 = end_delay[END_DELAY-1];

  // Sum the frame; a sample of the next frame may arrive with the end. An aborted frame's samples
  // stay in the thumbnail but are not counted, and the stored key and count are kept, so the next
  // frame is compared over the whole thumbnail.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess  <= {SUM_W{1'b0}};
      samples <= {COUNT_W{1'b0}};
    end else if (cut_abort) begin
      excess  <= {SUM_W{1'b0}};
      samples <= {COUNT_W{1'b0}};
    end else if (end_s4) begin
      excess  <= valid_s3 ? term_wide_s3 : {SUM_W{1'b0}};
      samples <= {{(COUNT_W - 1) {1'b0}}, valid_s3};
    end else if (valid_s3) begin
      excess  <= excess + term_wide_s3;
      samples <= samples + 1'b1;
    end
  end

  // Compare only with a thumbnail of the same view, grid and sample count
  assign key = {cfg_view_w, cfg_view_h, cfg_grid_cols, cfg_grid_rows};
  assign comparable = stored_valid & (stored_key == key) & (stored_samples == samples);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid <= 1'b0;
      stored_key <= {KEY_W{1'b0}};
      stored_samples <= {COUNT_W{1'b0}};
      cut_done <= 1'b0;
      cut_flag <= 1'b0;
    end else begin
      cut_done <= end_s4;
      cut_flag <= end_s4 & comparable & (excess > 0);
      if (end_s4) begin
        stored_valid <= (samples != {COUNT_W{1'b0}});
        stored_key <= key;
        stored_samples <= samples;
      end
    end
  end

endmodule
