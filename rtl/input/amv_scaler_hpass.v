// Scaler horizontal pass
module amv_scaler_hpass (
    clk,
    rst_n,
    cfg_view_w,
    cfg_view_h,
    cfg_small,
    cfg_step_x,
    sc_in_valid,
    sc_in_ready,
    sc_in_data,
    gate_free,
    gate_limit_left,
    gate_limit_right,
    out_idle,
    frame_start,
    rows_left,
    rows_right,
    ring_wr_en,
    ring_wr_view,
    ring_wr_slot,
    ring_wr_addr,
    ring_wr_data
);

  `include "amv_sizes.vh"

  localparam integer UP_W = AMV_PIXEL_W + AMV_VIEW_X_W + AMV_VIEW_Y_W + 2;
  localparam integer STEP_W = 16;
  localparam integer ACC_W = STEP_W + AMV_ANA_X_W + 1;
  localparam integer POS_W = AMV_VIEW_X_W + 12;
  localparam integer FRAC_W = 8;
  localparam integer ROW_COUNT_W = AMV_VIEW_Y_W + 1;
  localparam integer H_W = AMV_CHANNEL_W + 4;
  localparam integer RING_W = 3 * H_W;
  localparam integer DIFF_W = AMV_CHANNEL_W + 1;
  localparam integer PROD_W = DIFF_W + 5;
  localparam integer SUM_W = AMV_CHANNEL_W + 10;

  // Column queue: need, fraction, same pixel, column, last column
  localparam integer Q_DEPTH = 8;
  localparam integer Q_ADDR_W = 3;
  localparam integer Q_W = AMV_VIEW_X_W + FRAC_W + 1 + AMV_ANA_X_W + 1;
  localparam integer Q_LAST_BIT = 0;
  localparam integer Q_COL_LSB = 1;
  localparam integer Q_SAME_BIT = Q_COL_LSB + AMV_ANA_X_W;
  localparam integer Q_FRAC_LSB = Q_SAME_BIT + 1;
  localparam integer Q_NEED_LSB = Q_FRAC_LSB + FRAC_W;

  localparam [AMV_ANA_X_W-1:0] LAST_COL_SMALL = 9'd255;
  localparam [AMV_ANA_X_W-1:0] LAST_COL_LARGE = 9'd511;

  input wire clk;
  input wire rst_n;
  input wire [AMV_VIEW_X_W-1:0] cfg_view_w;
  input wire [AMV_VIEW_Y_W-1:0] cfg_view_h;
  input wire cfg_small;
  input wire [STEP_W-1:0] cfg_step_x;

  // Unpacked pixels; position fields are recounted here
  input wire sc_in_valid;
  output wire sc_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [UP_W-1:0] sc_in_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row gate from the vertical pass
  input wire [1:0] gate_free;
  input wire [ROW_COUNT_W-1:0] gate_limit_left;
  input wire [ROW_COUNT_W-1:0] gate_limit_right;
  input wire out_idle;

  output wire frame_start;
  output reg [ROW_COUNT_W-1:0] rows_left;
  output reg [ROW_COUNT_W-1:0] rows_right;

  // Ring write port
  output reg ring_wr_en;
  output reg ring_wr_view;
  output reg [1:0] ring_wr_slot;
  output reg [AMV_ANA_X_W-1:0] ring_wr_addr;
  output wire [RING_W-1:0] ring_wr_data;

  // Configuration copies
  reg [AMV_VIEW_X_W-1:0] w_last;
  reg [AMV_VIEW_X_W-1:0] w_before_last;
  reg [AMV_VIEW_Y_W-1:0] h_last;
  reg [POS_W-1:0] x_limit;

  // Column generator
  reg [AMV_ANA_X_W-1:0] gen_col;
  reg [ACC_W-1:0] gen_acc;
  reg [Q_ADDR_W:0] gen_tokens;
  reg g1_valid;
  reg signed [ACC_W:0] g1_pos;
  reg [AMV_ANA_X_W-1:0] g1_col;
  reg g1_last;
  reg g2_valid;
  // Bits below 1/256 pixel are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POS_W-1:0] g2_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AMV_ANA_X_W-1:0] g2_col;
  reg g2_last;

  // Column queue
  reg [Q_W-1:0] queue[0:Q_DEPTH-1];
  reg [Q_ADDR_W-1:0] q_wr_ptr;
  reg [Q_ADDR_W-1:0] q_rd_ptr;
  reg [Q_ADDR_W:0] q_count;

  // Pixel engine
  reg running;
  reg frame_end;
  reg row_end;
  reg cols_done;
  reg [AMV_VIEW_X_W-1:0] cur_x;
  reg [AMV_PIXEL_W-1:0] prev_pix;
  reg [AMV_PIXEL_W-1:0] curr_pix;
  reg row_view;
  reg [1:0] row_slot;
  reg row_final;
  reg [AMV_VIEW_Y_W-1:0] next_row;
  reg next_view;
  reg [1:0] next_slot;

  // Horizontal datapath
  reg h1_valid;
  reg [AMV_PIXEL_W-1:0] h1_left;
  reg [AMV_PIXEL_W-1:0] h1_right;
  reg [FRAC_W-1:0] h1_frac;
  reg [AMV_ANA_X_W-1:0] h1_col;
  reg h1_last;
  reg h1_view;
  reg [1:0] h1_slot;
  reg h2_valid;
  reg [AMV_PIXEL_W-1:0] h2_base;
  reg signed [DIFF_W-1:0] h2_diff[0:2];
  reg [FRAC_W-1:0] h2_frac;
  reg [AMV_ANA_X_W-1:0] h2_col;
  reg h2_last;
  reg h2_view;
  reg [1:0] h2_slot;
  reg h3_valid;
  reg [AMV_PIXEL_W-1:0] h3_base;
  reg signed [PROD_W-1:0] h3_prod_lo[0:2];
  reg signed [PROD_W-1:0] h3_prod_hi[0:2];
  reg [AMV_ANA_X_W-1:0] h3_col;
  reg h3_last;
  reg h3_view;
  reg [1:0] h3_slot;
  reg ring_wr_last;
  reg [H_W-1:0] ring_value[0:2];

  wire [AMV_ANA_X_W-1:0] last_col;
  wire gen_issue;
  wire signed [ACC_W:0] gen_pos;
  wire [AMV_VIEW_X_W-1:0] g2_int;
  wire g2_same;
  wire [Q_W-1:0] q_entry;
  wire [Q_W-1:0] head;
  wire head_valid;
  wire head_next_valid;
  wire [AMV_VIEW_X_W-1:0] head_need;
  wire [AMV_VIEW_X_W-1:0] head_next_need;
  wire head_last;
  wire emit;
  wire emit_last;
  wire row_gate;
  wire hpipe_busy;
  wire take_start;
  wire take_more;
  wire take;
  wire row_start;
  wire [1:0] next_slot_inc;
  wire start_final;
  wire pixel_last;
  wire [AMV_PIXEL_W-1:0] in_pixel;

  integer ch;

  assign last_col = cfg_small ? LAST_COL_SMALL : LAST_COL_LARGE;
  assign in_pixel = sc_in_data[AMV_PIXEL_W-1:0];

  // Register the configuration
  always @(posedge clk) begin
    w_last <= cfg_view_w - 1'b1;
    w_before_last <= cfg_view_w - {{(AMV_VIEW_X_W - 2) {1'b0}}, 2'd2};
    h_last <= cfg_view_h - 1'b1;
    x_limit <= {w_last, 12'd0};
  end

  // Generate column positions ahead of the pixels, up to the queue size
  assign gen_issue = running & ~frame_start & (gen_tokens != Q_DEPTH[Q_ADDR_W:0]);
  assign gen_pos   = $signed({2'b00, gen_acc[ACC_W-1:1]}) - 2048;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_col <= {AMV_ANA_X_W{1'b0}};
      gen_acc <= {ACC_W{1'b0}};
      gen_tokens <= {(Q_ADDR_W + 1) {1'b0}};
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else if (frame_start) begin
      gen_col <= {AMV_ANA_X_W{1'b0}};
      gen_acc <= {{(ACC_W - STEP_W) {1'b0}}, cfg_step_x};
      gen_tokens <= {(Q_ADDR_W + 1) {1'b0}};
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else begin
      g1_valid   <= gen_issue;
      g2_valid   <= g1_valid;
      gen_tokens <= gen_tokens + {{Q_ADDR_W{1'b0}}, gen_issue} - {{Q_ADDR_W{1'b0}}, emit};
      if (gen_issue) begin
        if (gen_col == last_col) begin
          gen_col <= {AMV_ANA_X_W{1'b0}};
          gen_acc <= {{(ACC_W - STEP_W) {1'b0}}, cfg_step_x};
        end else begin
          gen_col <= gen_col + 1'b1;
          gen_acc <= gen_acc + {{(ACC_W - STEP_W - 1) {1'b0}}, cfg_step_x, 1'b0};
        end
      end
    end
  end

  // Clamp the position to the view
  always @(posedge clk) begin
    g1_pos  <= gen_pos;
    g1_col  <= gen_col;
    g1_last <= (gen_col == last_col);
    if (g1_pos[ACC_W]) begin
      g2_pos <= {POS_W{1'b0}};
    end else if (g1_pos > $signed({4'b0000, x_limit})) begin
      g2_pos <= x_limit;
    end else begin
      g2_pos <= g1_pos[POS_W-1:0];
    end
    g2_col  <= g1_col;
    g2_last <= g1_last;
  end

  // Split into pixel and fraction; the last pixel pairs with itself
  assign g2_int  = g2_pos[POS_W-1:12];
  assign g2_same = (g2_int == w_last);
  assign q_entry = {g2_same ? g2_int : g2_int + 1'b1, g2_pos[11:4], g2_same, g2_col, g2_last};

  always @(posedge clk) begin
    if (g2_valid) begin
      queue[q_wr_ptr] <= q_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_ptr <= {Q_ADDR_W{1'b0}};
      q_rd_ptr <= {Q_ADDR_W{1'b0}};
      q_count  <= {(Q_ADDR_W + 1) {1'b0}};
    end else if (frame_start) begin
      q_wr_ptr <= {Q_ADDR_W{1'b0}};
      q_rd_ptr <= {Q_ADDR_W{1'b0}};
      q_count  <= {(Q_ADDR_W + 1) {1'b0}};
    end else begin
      q_count <= q_count + {{Q_ADDR_W{1'b0}}, g2_valid} - {{Q_ADDR_W{1'b0}}, emit};
      if (g2_valid) begin
        q_wr_ptr <= q_wr_ptr + 1'b1;
      end
      if (emit) begin
        q_rd_ptr <= q_rd_ptr + 1'b1;
      end
    end
  end

  assign head = queue[q_rd_ptr];
  assign head_valid = (q_count != {(Q_ADDR_W + 1) {1'b0}});
  assign head_next_valid = (q_count > {{Q_ADDR_W{1'b0}}, 1'b1});
  assign head_need = head[Q_NEED_LSB+:AMV_VIEW_X_W];
  assign head_next_need = queue[q_rd_ptr+1'b1][Q_NEED_LSB+:AMV_VIEW_X_W];
  assign head_last = head[Q_LAST_BIT];

  // Emit a column once its right-hand pixel is in
  assign emit = running & head_valid & ~cols_done & (cur_x == head_need);
  assign emit_last = emit & head_last;

  assign hpipe_busy = h1_valid | h2_valid | h3_valid | ring_wr_en;

  // Hold a new row while its ring slot still feeds a pending output line
  assign row_gate = frame_end | (next_view ? (gate_free[1] | ({1'b0, next_row} <= gate_limit_right))
                                           : (gate_free[0] | ({1'b0, next_row} <= gate_limit_left)));

  // A new frame waits for the previous frame's last line reads and for the last
  // ring write, because the frame start clears the row counts.
  assign take_start = row_end & (cols_done | emit_last) & row_gate &
      (~frame_end | (out_idle & cols_done & ~hpipe_busy));
  assign take_more = ~row_end & (cols_done | (head_valid & (cur_x < head_need)) |
                                 (emit & (head_last | (head_next_valid & (cur_x < head_next_need)))));
  assign sc_in_ready = running & (take_start | take_more);
  assign take = sc_in_valid & sc_in_ready;
  assign row_start = take & row_end;
  assign frame_start = row_start & frame_end;

  // Track the row, its view and its ring slot
  assign next_slot_inc = (next_slot == 2'd2) ? 2'd0 : next_slot + 1'b1;
  assign start_final = ~frame_end & next_view & (next_row == h_last);
  assign pixel_last = row_end ? (w_last == {AMV_VIEW_X_W{1'b0}}) : (cur_x == w_before_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      frame_end <= 1'b1;
      row_end <= 1'b1;
      cols_done <= 1'b1;
      cur_x <= {AMV_VIEW_X_W{1'b0}};
      row_view <= 1'b0;
      row_slot <= 2'd0;
      row_final <= 1'b0;
      next_row <= {AMV_VIEW_Y_W{1'b0}};
      next_view <= 1'b0;
      next_slot <= 2'd0;
    end else begin
      running <= 1'b1;
      if (take) begin
        row_end <= pixel_last;
        frame_end <= pixel_last & (row_end ? start_final : row_final);
        cur_x <= row_end ? {AMV_VIEW_X_W{1'b0}} : cur_x + 1'b1;
      end
      if (row_start) begin
        cols_done <= 1'b0;
      end else if (emit_last) begin
        cols_done <= 1'b1;
      end
      if (frame_start) begin
        row_view  <= 1'b0;
        row_slot  <= 2'd0;
        row_final <= 1'b0;
        next_row  <= {AMV_VIEW_Y_W{1'b0}};
        next_view <= 1'b1;
        next_slot <= 2'd0;
      end else if (row_start) begin
        row_view  <= next_view;
        row_slot  <= next_slot;
        row_final <= start_final;
        next_view <= ~next_view;
        if (next_view) begin
          next_row  <= next_row + 1'b1;
          next_slot <= next_slot_inc;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      prev_pix <= curr_pix;
      curr_pix <= in_pixel;
    end
  end

  // Interpolate across: left pixel, difference, two partial products, sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid   <= 1'b0;
      h2_valid   <= 1'b0;
      h3_valid   <= 1'b0;
      ring_wr_en <= 1'b0;
    end else begin
      h1_valid   <= emit;
      h2_valid   <= h1_valid;
      h3_valid   <= h2_valid;
      ring_wr_en <= h3_valid;
    end
  end

  always @(posedge clk) begin
    h1_left  <= head[Q_SAME_BIT] ? curr_pix : prev_pix;
    h1_right <= curr_pix;
    h1_frac  <= head[Q_FRAC_LSB+:FRAC_W];
    h1_col   <= head[Q_COL_LSB+:AMV_ANA_X_W];
    h1_last  <= head_last;
    h1_view  <= row_view;
    h1_slot  <= row_slot;

    h2_base  <= h1_left;
    for (ch = 0; ch < 3; ch = ch + 1) begin
      h2_diff[ch] <= $signed({1'b0, h1_right[ch*AMV_CHANNEL_W+:AMV_CHANNEL_W]}) -
          $signed({1'b0, h1_left[ch*AMV_CHANNEL_W+:AMV_CHANNEL_W]});
    end
    h2_frac <= h1_frac;
    h2_col  <= h1_col;
    h2_last <= h1_last;
    h2_view <= h1_view;
    h2_slot <= h1_slot;

    h3_base <= h2_base;
    for (ch = 0; ch < 3; ch = ch + 1) begin
      h3_prod_lo[ch] <= h2_diff[ch] * $signed({1'b0, h2_frac[3:0]});
      h3_prod_hi[ch] <= h2_diff[ch] * $signed({1'b0, h2_frac[7:4]});
    end
    h3_col  <= h2_col;
    h3_last <= h2_last;
    h3_view <= h2_view;
    h3_slot <= h2_slot;

    for (ch = 0; ch < 3; ch = ch + 1) begin
      ring_value[ch] <=
          horizontal_sum(h3_base[ch*AMV_CHANNEL_W+:AMV_CHANNEL_W], h3_prod_lo[ch], h3_prod_hi[ch]);
    end
    ring_wr_addr <= h3_col;
    ring_wr_last <= h3_last;
    ring_wr_view <= h3_view;
    ring_wr_slot <= h3_slot;
  end

  assign ring_wr_data = {ring_value[2], ring_value[1], ring_value[0]};

  // Count the rows of each view that are complete in the ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_left  <= {ROW_COUNT_W{1'b0}};
      rows_right <= {ROW_COUNT_W{1'b0}};
    end else if (frame_start) begin
      rows_left  <= {ROW_COUNT_W{1'b0}};
      rows_right <= {ROW_COUNT_W{1'b0}};
    end else if (ring_wr_en & ring_wr_last) begin
      if (ring_wr_view) begin
        rows_right <= rows_right + 1'b1;
      end else begin
        rows_left <= rows_left + 1'b1;
      end
    end
  end

  // Round 4 fraction bits off left * 256 + difference * fraction. The sum is
  // never negative and stays below 2^18.
  /* verilator lint_off UNUSEDSIGNAL */
  function [H_W-1:0] horizontal_sum;
    input [AMV_CHANNEL_W-1:0] base;
    input [PROD_W-1:0] prod_lo;
    input [PROD_W-1:0] prod_hi;
    reg [SUM_W-1:0] sum;
    begin
      sum = {2'b00, base, 8'd0} + {{(SUM_W - PROD_W) {prod_lo[PROD_W-1]}}, prod_lo} +
          {prod_hi, 4'd0} + {{(SUM_W - 4) {1'b0}}, 4'd8};
      horizontal_sum = sum[H_W+3:4];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
