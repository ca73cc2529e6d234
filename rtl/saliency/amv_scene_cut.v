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
  localparam integer GROUP_DEPTH = 2048;
  localparam integer LEVELS = 2;
  localparam integer READ = 1 + 2 * LEVELS;
  localparam integer COMPARE = 1 + READ;
  localparam integer SUM = COMPARE + 1;
  localparam integer END_DELAY = SUM + 1;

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

  reg [SUM:1] stage_valid;
  reg [LUMA_W-1:0] stage_luma[1:COMPARE];
  reg [ADDR_W-1:0] addr_s1;
  wire [LUMA_W-1:0] previous_compare;
  wire [LUMA_W-1:0] luma_compare;
  wire [LUMA_W-1:0] difference_compare;
  reg signed [TERM_W-1:0] term_sum;
  wire valid_sum;
  reg [END_DELAY-1:0] end_delay;
  wire end_last;
  integer stage;

  // The read valid of the RAM is read by no logic here
  // verilator lint_off UNUSEDSIGNAL
  wire thumbnail_valid;
  // verilator lint_on UNUSEDSIGNAL

  reg signed [SUM_W-1:0] excess;
  reg [COUNT_W-1:0] samples;
  wire signed [SUM_W-1:0] term_wide;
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

  // Step the samples through the RAM's read latency
  // An abort drops every sample in flight from the sum, however short the abort, because the
  // loop is longer than the abort pulse may be. Their writes have already issued and stay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {SUM{1'b0}};
    end else if (cut_abort) begin
      stage_valid <= {{(SUM - 1) {1'b0}}, take};
    end else begin
      stage_valid <= {stage_valid[SUM-1:1], take};
    end
  end

  always @(posedge clk) begin
    addr_s1 <= in_addr;
    stage_luma[1] <= thumb_data[THUMB_LUMA_LSB+:LUMA_W];
    for (stage = 2; stage <= COMPARE; stage = stage + 1) begin
      stage_luma[stage] <= stage_luma[stage-1];
    end
  end

  // Swap the new sample for the previous frame's in one access
  // The write data is the incoming sample and never the word read, so no forwarding is needed.
  // The read and write of a sample reach the macro in the same cycle, as with a flat RAM.
  amv_ram_tree #(
      .WIDTH      (LUMA_W),
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(GROUP_DEPTH),
      .LEVELS     (LEVELS)
  ) u_thumbnail (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (stage_valid[1]),
      .wr_addr (addr_s1),
      .wr_data (stage_luma[1]),
      .rd_en   (stage_valid[1]),
      .rd_addr (addr_s1),
      .rd_data (previous_compare),
      .rd_valid(thumbnail_valid)
  );

  // Compare 256 |difference| with the threshold sample by sample, so that the
  // sign of the sum says whether the mean exceeds it
  assign luma_compare = stage_luma[COMPARE];
  assign difference_compare = (luma_compare > previous_compare) ? luma_compare - previous_compare :
      previous_compare - luma_compare;

  always @(posedge clk) begin
    term_sum <= $signed({2'b00, difference_compare, 8'd0}) - $signed({2'b00, cfg_threshold});
  end

  assign valid_sum = stage_valid[SUM];
  assign term_wide = {{(SUM_W - TERM_W) {term_sum[TERM_W-1]}}, term_sum};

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

  assign end_last = end_delay[END_DELAY-1];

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
    end else if (end_last) begin
      excess  <= valid_sum ? term_wide : {SUM_W{1'b0}};
      samples <= {{(COUNT_W - 1) {1'b0}}, valid_sum};
    end else if (valid_sum) begin
      excess  <= excess + term_wide;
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
      cut_done <= end_last;
      cut_flag <= end_last & comparable & (excess > 0);
      if (end_last) begin
        stored_valid <= (samples != {COUNT_W{1'b0}});
        stored_key <= key;
        stored_samples <= samples;
      end
    end
  end

endmodule
