// Correspondence binner
module amv_binner (
    clk,
    rst_n,
    cfg_scratch,
    cfg_bin_set,
    cfg_grid_cols,
    cfg_grid_rows,
    cfg_recip_x,
    cfg_recip_y,
    bin_start_allowed,
    match_valid,
    match_ready,
    match_data,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    b_valid,
    b_resp,
    bin_done,
    bin_dropped,
    bin_error,
    bin_count
);

  `include "amv_if.vh"
  `include "amv_axi.vh"

  parameter integer VIEW = 0;

  localparam integer WINDOW_ROWS = 16;
  localparam integer SLOT_W = 4;
  localparam integer MAX_COLS = 192;
  localparam integer COL_W = 8;
  localparam integer ROW_W = 7;
  localparam integer WIN_DEPTH = WINDOW_ROWS * MAX_COLS;
  localparam integer WIN_ADDR_W = 12;
  localparam integer VERTEX_W = 15;
  localparam integer ENTRIES = 4;
  localparam integer CONF_MSB = AMV_MATCH_CONF_LSB + AMV_MATCH_CONF_W - 1;
  localparam integer RECIP_W = 16;
  localparam integer PROD_W = AMV_COORD_W + RECIP_W;
  localparam integer CELL_SHIFT = 18;
  localparam integer CELL_W = PROD_W - CELL_SHIFT;
  localparam integer OFFSET_W = ROW_W + 1;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_ADDR_W = 4;
  localparam integer PENDING_W = 7;
  localparam integer PENDING_LIMIT = 96;
  localparam integer AHEAD_W = 5;
  localparam integer COUNT_W = 16;
  localparam integer BIN_SHIFT = 5;
  localparam integer WIN_GROUP_DEPTH = 256;
  localparam integer WIN_LEVELS = 2;
  localparam integer WIN_LATENCY = 1 + 2 * WIN_LEVELS;
  localparam [AMV_AXI_ADDR_W-1:0] BLOCK_VIEW = (VIEW != 0) ? AMV_SCR_BIN_BLOCK : {AMV_AXI_ADDR_W{1'b0}};
  localparam [AMV_AXI_ADDR_W-1:0] BLOCK_SET0 = AMV_SCR_BINS + BLOCK_VIEW;
  localparam [AMV_AXI_ADDR_W-1:0] BLOCK_SET1 = AMV_SCR_BINS + AMV_SCR_BIN_BLOCK + AMV_SCR_BIN_BLOCK + BLOCK_VIEW;

  input wire clk;
  input wire rst_n;
  input wire [AMV_AXI_ADDR_W-1:0] cfg_scratch;
  input wire cfg_bin_set;
  input wire [COL_W-1:0] cfg_grid_cols;
  input wire [ROW_W-1:0] cfg_grid_rows;
  input wire [RECIP_W-1:0] cfg_recip_x;
  input wire [RECIP_W-1:0] cfg_recip_y;
  input wire bin_start_allowed;
  input wire match_valid;
  output wire match_ready;
  input wire [AMV_MATCH_REC_W-1:0] match_data;
  output reg aw_valid;
  input wire aw_ready;
  output reg [AMV_AXI_ADDR_W-1:0] aw_addr;
  output wire [AMV_AXI_LEN_W-1:0] aw_len;
  output reg w_valid;
  input wire w_ready;
  output reg [AMV_AXI_DATA_W-1:0] w_data;
  output wire [AMV_AXI_STRB_W-1:0] w_strb;
  input wire b_valid;
  input wire [AMV_AXI_RESP_W-1:0] b_resp;
  output reg bin_done;
  output reg bin_dropped;
  output reg bin_error;
  output reg [COUNT_W-1:0] bin_count;

  integer rank;
  integer row;
  integer stage;
  integer older;
  integer distance;

  // Front stages: record, two multiply stages, decision
  reg run;
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;
  reg [AMV_MATCH_REC_W-1:0] record_s1;
  reg [AMV_MATCH_REC_W-1:0] record_s2;
  reg [AMV_MATCH_REC_W-1:0] record_s3;
  reg [AMV_MATCH_REC_W-1:0] record_s4;
  reg [COL_W-1:0] cell_x_s4;
  reg [ROW_W-1:0] cell_y_s4;
  reg [WIN_ADDR_W-1:0] win_addr_s4;
  // Only the integer cell part of the products is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] product_x_s3;
  wire [PROD_W-1:0] product_y_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELL_W-1:0] cell_x_s3;
  wire [CELL_W-1:0] cell_y_s3;
  wire [COL_W-1:0] col_limit;
  wire [ROW_W-1:0] row_limit;
  wire [COL_W-1:0] cell_x_clamped;
  wire [ROW_W-1:0] cell_y_clamped;
  wire front_move;
  wire take;

  // Decision stage
  wire mark_s4;
  wire last_s4;
  wire [OFFSET_W-1:0] row_offset_s4;
  wire drop_s4;
  wire keep_s4;
  wire mark_s3;
  wire last_s3;
  wire [ROW_W:0] flush_limit_s3;
  reg [ROW_W:0] flush_limit_s4;
  reg flush_active;
  wire go_s4;

  // Flush walk over the written-out rows
  reg [ROW_W-1:0] next_row;
  reg [ROW_W-1:0] next_row_next;
  reg [COL_W-1:0] flush_col;
  reg [VERTEX_W-1:0] flush_vertex;
  wire [WIN_ADDR_W-1:0] flush_win_addr;
  wire flush_row_end;
  wire frame_restart;
  wire flush_issue;
  reg [OUT_ADDR_W:0] out_used;

  // Read issue, cell loop and merge
  reg valid_s5;
  reg flush_s5;
  reg [SLOT_W-1:0] slot_s5;
  reg [COL_W-1:0] col_s5;
  reg [WIN_ADDR_W-1:0] win_addr_s5;
  reg [AMV_MATCH_W-1:0] entry_s5;
  reg [VERTEX_W-1:0] vertex_s5;
  reg [WIN_LATENCY:1] loop_valid;
  reg [WIN_LATENCY:1] loop_flush;
  reg [WIN_LATENCY:1] loop_held;
  reg [SLOT_W-1:0] loop_slot[1:WIN_LATENCY];
  reg [COL_W-1:0] loop_col[1:WIN_LATENCY];
  reg [WIN_ADDR_W-1:0] loop_addr[1:WIN_LATENCY];
  reg [AMV_MATCH_W-1:0] loop_entry[1:WIN_LATENCY];
  reg [VERTEX_W-1:0] loop_vertex[1:WIN_LATENCY];
  wire valid_s6;
  wire flush_s6;
  wire held_s6;
  wire [SLOT_W-1:0] slot_s6;
  wire [COL_W-1:0] col_s6;
  wire [WIN_ADDR_W-1:0] win_addr_s6;
  wire [AMV_MATCH_W-1:0] entry_s6;
  wire [VERTEX_W-1:0] vertex_s6;
  wire [WIN_LATENCY:0] ahead_s4;
  wire [WIN_LATENCY:0] ahead_flush;
  reg [WIN_LATENCY:0] forward_s5;
  reg [WIN_LATENCY:0] loop_forward[1:WIN_LATENCY];
  wire [WIN_LATENCY:0] forward_s6;
  reg [AMV_BIN_W-1:0] word_history[1:WIN_LATENCY];
  reg valid_s7;
  reg flush_s7;
  reg [SLOT_W-1:0] slot_s7;
  reg [COL_W-1:0] col_s7;
  reg [WIN_ADDR_W-1:0] win_addr_s7;
  reg [AMV_BIN_W-1:0] word_s7;
  reg [MAX_COLS-1:0] win_held[0:WINDOW_ROWS-1];
  wire [(1 << COL_W)-1:0] held_row_s5;
  wire [AMV_BIN_W-1:0] win_rd_data;
  wire win_rd_valid;
  reg [AMV_BIN_W-1:0] old_s6;
  reg [AMV_BIN_W-1:0] merged_s6;
  reg [ENTRIES-1:0] above_s6;

  // Write client
  reg [AMV_AXI_ADDR_W-1:0] bin_base;
  wire [AMV_AXI_ADDR_W-1:0] word_addr_s6;
  wire out_push;
  wire addr_valid;
  wire [AMV_AXI_ADDR_W-1:0] addr_head;
  wire data_valid;
  wire [AMV_AXI_DATA_W-1:0] data_head;
  wire aw_load;
  wire aw_take;
  wire w_load;
  reg [AHEAD_W-1:0] aw_ahead;
  reg [PENDING_W-1:0] pending;
  wire [PENDING_W-1:0] pending_next;
  reg [COUNT_W-1:0] match_total;
  wire frame_end;

  // Accept records while the front stages move
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  assign front_move = ~valid_s4 | go_s4;
  assign match_ready = run & front_move;
  assign take = match_valid & match_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (front_move) begin
      valid_s1 <= take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (front_move) begin
      record_s1 <= match_data;
      record_s2 <= record_s1;
      record_s3 <= record_s2;
      record_s4 <= record_s3;
    end
  end

  // Scale the source point by the cell reciprocals
  amv_feat_mul #(
      .A_W   (AMV_COORD_W),
      .B_W   (RECIP_W),
      .SIGNED(0)
  ) u_mul_x (
      .clk    (clk),
      .en     (front_move),
      .a      (record_s1[AMV_MATCH_SRC_X_LSB+:AMV_COORD_W]),
      .b      (cfg_recip_x),
      .product(product_x_s3)
  );

  amv_feat_mul #(
      .A_W   (AMV_COORD_W),
      .B_W   (RECIP_W),
      .SIGNED(0)
  ) u_mul_y (
      .clk    (clk),
      .en     (front_move),
      .a      (record_s1[AMV_MATCH_SRC_Y_LSB+:AMV_COORD_W]),
      .b      (cfg_recip_y),
      .product(product_y_s3)
  );

  // Clamp to the last cell and place it in the window
  assign cell_x_s3 = product_x_s3[PROD_W-1:CELL_SHIFT];
  assign cell_y_s3 = product_y_s3[PROD_W-1:CELL_SHIFT];
  assign col_limit = cfg_grid_cols - 8'd2;
  assign row_limit = cfg_grid_rows - 7'd2;
  assign cell_x_clamped = (cell_x_s3 > {{(CELL_W - COL_W) {1'b0}}, col_limit}) ? col_limit : cell_x_s3[COL_W-1:0];
  assign cell_y_clamped = (cell_y_s3 > {{(CELL_W - ROW_W) {1'b0}}, row_limit}) ? row_limit : cell_y_s3[ROW_W-1:0];

  always @(posedge clk) begin
    if (front_move) begin
      cell_x_s4 <= cell_x_clamped;
      cell_y_s4 <= cell_y_clamped;
      win_addr_s4 <= {1'b0, cell_y_clamped[SLOT_W-1:0], 7'd0} + {2'b00, cell_y_clamped[SLOT_W-1:0], 6'd0} +
                     {{(WIN_ADDR_W - COL_W) {1'b0}}, cell_x_clamped};
    end
  end

  // Decide: bin or drop a match, flush rows below a marker
  assign mark_s4 = record_s4[AMV_MATCH_MARK_BIT];
  assign last_s4 = record_s4[AMV_MATCH_LAST_BIT];
  assign row_offset_s4 = {1'b0, cell_y_s4} - {1'b0, next_row};
  assign drop_s4 = row_offset_s4[OFFSET_W-1] | (row_offset_s4[OFFSET_W-2:0] >= WINDOW_ROWS[ROW_W-1:0]);
  assign keep_s4 = valid_s4 & ~mark_s4 & ~drop_s4;

  // The last marker stays until the frame is done, so the next frame waits
  assign go_s4 = ~mark_s4 | (last_s4 ? bin_done : ~flush_active);

  assign flush_row_end = (flush_col == cfg_grid_cols - 1'b1);
  assign flush_win_addr = {1'b0, next_row[SLOT_W-1:0], 7'd0} + {2'b00, next_row[SLOT_W-1:0], 6'd0} +
                          {{(WIN_ADDR_W - COL_W) {1'b0}}, flush_col};
  assign flush_issue = flush_active & bin_start_allowed & (out_used < OUT_DEPTH[OUT_ADDR_W:0]);

  // Walk the rows below the marker, column by column
  assign frame_restart = bin_done & valid_s4 & mark_s4 & last_s4;

  always @(*) begin
    if (flush_issue & flush_row_end) begin
      next_row_next = next_row + 1'b1;
    end else if (frame_restart) begin
      next_row_next = {ROW_W{1'b0}};
    end else begin
      next_row_next = next_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row <= {ROW_W{1'b0}};
      flush_col <= {COL_W{1'b0}};
      flush_vertex <= {VERTEX_W{1'b0}};
    end else begin
      next_row <= next_row_next;
      if (flush_issue & flush_row_end) begin
        flush_col <= {COL_W{1'b0}};
        flush_vertex <= {{(VERTEX_W - ROW_W) {1'b0}}, next_row_next};
      end else if (flush_issue) begin
        flush_col <= flush_col + 1'b1;
        flush_vertex <= flush_vertex + {{(VERTEX_W - ROW_W) {1'b0}}, cfg_grid_rows};
      end else if (frame_restart) begin
        flush_vertex <= {VERTEX_W{1'b0}};
      end
    end
  end

  // Decide a cycle ahead whether the marker has rows left, to keep the
  // compare off the stall path of the front stages
  assign mark_s3 = record_s3[AMV_MATCH_MARK_BIT];
  assign last_s3 = record_s3[AMV_MATCH_LAST_BIT];
  assign flush_limit_s3 = last_s3 ? {1'b0, cfg_grid_rows} : {1'b0, cell_y_clamped};

  always @(posedge clk) begin
    if (front_move) begin
      flush_limit_s4 <= flush_limit_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active <= 1'b0;
    end else if (front_move) begin
      flush_active <= valid_s3 & mark_s3 & ({1'b0, next_row_next} < flush_limit_s3);
    end else begin
      flush_active <= flush_active & ({1'b0, next_row_next} < flush_limit_s4);
    end
  end

  // Count output slots taken by flushed words still in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_used <= {(OUT_ADDR_W + 1) {1'b0}};
    end else begin
      out_used <= out_used + {{OUT_ADDR_W{1'b0}}, flush_issue} - {{OUT_ADDR_W{1'b0}}, w_load};
    end
  end

  // Find the newest operation on the same word that the read will not see.
  // Bit d-1 marks the one d places ahead once the new one is in stage 5, and
  // its merged word is taken at the merge in place of the read data.
  function [WIN_LATENCY:0] newest_ahead;
    input [WIN_ADDR_W-1:0] addr;
    reg [WIN_LATENCY:0] match;
    integer index;
    begin
      match[0] = valid_s5 & (win_addr_s5 == addr);
      for (index = 1; index <= WIN_LATENCY; index = index + 1) begin
        match[index] = loop_valid[index] & (loop_addr[index] == addr);
      end
      newest_ahead = match & ~(match - 1'b1);
    end
  endfunction

  assign ahead_s4 = newest_ahead(win_addr_s4);
  assign ahead_flush = newest_ahead(flush_win_addr);

  // Read the window word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      flush_s5 <= 1'b0;
    end else begin
      valid_s5 <= keep_s4 | flush_issue;
      flush_s5 <= flush_issue;
    end
  end

  always @(posedge clk) begin
    if (flush_issue) begin
      slot_s5 <= next_row[SLOT_W-1:0];
      col_s5 <= flush_col;
      win_addr_s5 <= flush_win_addr;
    end else begin
      slot_s5 <= cell_y_s4[SLOT_W-1:0];
      col_s5 <= cell_x_s4;
      win_addr_s5 <= win_addr_s4;
    end
    entry_s5   <= record_s4[AMV_MATCH_W-1:0];
    vertex_s5  <= flush_vertex;
    forward_s5 <= flush_issue ? ahead_flush : ahead_s4;
  end

  amv_ram_tree #(
      .WIDTH      (AMV_BIN_W),
      .DEPTH      (WIN_DEPTH),
      .ADDR_W     (WIN_ADDR_W),
      .GROUP_DEPTH(WIN_GROUP_DEPTH),
      .LEVELS     (WIN_LEVELS)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (valid_s7 & ~flush_s7),
      .wr_addr (win_addr_s7),
      .wr_data (word_s7),
      .rd_en   (valid_s5),
      .rd_addr (win_addr_s5),
      .rd_data (win_rd_data),
      .rd_valid(win_rd_valid)
  );

  // Pad the held row to every column index so that no read passes its end
  assign held_row_s5 = {{((1 << COL_W) - MAX_COLS) {1'b0}}, win_held[slot_s5]};

  // Carry each operation around the loop to its data return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid <= {WIN_LATENCY{1'b0}};
    end else begin
      loop_valid <= {loop_valid[WIN_LATENCY-1:1], valid_s5};
    end
  end

  always @(posedge clk) begin
    loop_flush <= {loop_flush[WIN_LATENCY-1:1], flush_s5};
    loop_held <= {loop_held[WIN_LATENCY-1:1], held_row_s5[col_s5]};
    loop_slot[1] <= slot_s5;
    loop_col[1] <= col_s5;
    loop_addr[1] <= win_addr_s5;
    loop_entry[1] <= entry_s5;
    loop_vertex[1] <= vertex_s5;
    loop_forward[1] <= forward_s5;
    for (stage = 2; stage <= WIN_LATENCY; stage = stage + 1) begin
      loop_slot[stage] <= loop_slot[stage-1];
      loop_col[stage] <= loop_col[stage-1];
      loop_addr[stage] <= loop_addr[stage-1];
      loop_entry[stage] <= loop_entry[stage-1];
      loop_vertex[stage] <= loop_vertex[stage-1];
      loop_forward[stage] <= loop_forward[stage-1];
    end
  end

  assign valid_s6 = loop_valid[WIN_LATENCY];
  assign flush_s6 = loop_flush[WIN_LATENCY];
  assign held_s6 = loop_held[WIN_LATENCY];
  assign slot_s6 = loop_slot[WIN_LATENCY];
  assign col_s6 = loop_col[WIN_LATENCY];
  assign win_addr_s6 = loop_addr[WIN_LATENCY];
  assign entry_s6 = loop_entry[WIN_LATENCY];
  assign vertex_s6 = loop_vertex[WIN_LATENCY];
  assign forward_s6 = loop_forward[WIN_LATENCY];

  // Merge: take the newest copy of the bin and insert the match by rank
  always @(*) begin
    if (forward_s6[0]) begin
      old_s6 = word_s7;
    end else if (held_s6) begin
      old_s6 = win_rd_data;
    end else begin
      old_s6 = {AMV_BIN_W{1'b0}};
    end
    for (distance = 1; distance <= WIN_LATENCY; distance = distance + 1) begin
      if (forward_s6[distance]) begin
        old_s6 = word_history[distance];
      end
    end
  end

  always @(*) begin
    for (rank = 0; rank < ENTRIES; rank = rank + 1) begin
      above_s6[rank] = old_s6[rank*AMV_MATCH_W+AMV_MATCH_CONF_LSB+:AMV_MATCH_CONF_W] >=
                       entry_s6[CONF_MSB:AMV_MATCH_CONF_LSB];
    end
  end

  always @(*) begin
    merged_s6[0+:AMV_MATCH_W] = above_s6[0] ? old_s6[0+:AMV_MATCH_W] : entry_s6;
    for (rank = 1; rank < ENTRIES; rank = rank + 1) begin
      if (above_s6[rank]) begin
        merged_s6[rank*AMV_MATCH_W+:AMV_MATCH_W] = old_s6[rank*AMV_MATCH_W+:AMV_MATCH_W];
      end else if (above_s6[rank-1]) begin
        merged_s6[rank*AMV_MATCH_W+:AMV_MATCH_W] = entry_s6;
      end else begin
        merged_s6[rank*AMV_MATCH_W+:AMV_MATCH_W] = old_s6[(rank-1)*AMV_MATCH_W+:AMV_MATCH_W];
      end
    end
  end

  // Write back; a flushed bin is left empty
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      flush_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
      flush_s7 <= flush_s6;
    end
  end

  always @(posedge clk) begin
    slot_s7 <= slot_s6;
    col_s7 <= col_s6;
    win_addr_s7 <= win_addr_s6;
    word_s7 <= flush_s6 ? {AMV_BIN_W{1'b0}} : merged_s6;
    word_history[1] <= word_s7;
    for (older = 2; older <= WIN_LATENCY; older = older + 1) begin
      word_history[older] <= word_history[older-1];
    end
  end

  // The checker compares the window returns with the loop
  wire unused_window_valid;
  assign unused_window_valid = win_rd_valid;

  // Track which window words hold matches of this frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < WINDOW_ROWS; row = row + 1) begin
        win_held[row] <= {MAX_COLS{1'b0}};
      end
    end else if (valid_s7) begin
      win_held[slot_s7][col_s7] <= ~flush_s7;
    end
  end

  // Queue flushed words with their addresses
  always @(posedge clk) begin
    bin_base <= cfg_scratch + (cfg_bin_set ? BLOCK_SET1 : BLOCK_SET0);
  end

  assign word_addr_s6 = bin_base + {{(AMV_AXI_ADDR_W - VERTEX_W - BIN_SHIFT) {1'b0}}, vertex_s6, {BIN_SHIFT{1'b0}}};
  assign out_push = valid_s6 & flush_s6;

  // Slots are reserved at issue, so both queues always have room here
  /* verilator lint_off PINCONNECTEMPTY */
  amv_sync_fifo #(
      .WIDTH (AMV_AXI_ADDR_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (),
      .in_data  (word_addr_s6),
      .out_valid(addr_valid),
      .out_ready(aw_load),
      .out_data (addr_head),
      .level    ()
  );

  amv_sync_fifo #(
      .WIDTH (AMV_AXI_DATA_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (),
      .in_data  (old_s6),
      .out_valid(data_valid),
      .out_ready(w_load),
      .out_data (data_head),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue addresses while the set may be written
  assign aw_take = aw_valid & aw_ready;
  assign aw_load = addr_valid & bin_start_allowed & (~aw_valid | aw_ready) & (pending < PENDING_LIMIT[PENDING_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (~aw_valid | aw_ready) begin
      aw_valid <= aw_load;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr <= addr_head;
    end
  end

  assign aw_len = {AMV_AXI_LEN_W{1'b0}};

  // Send data only behind its address
  assign w_load = data_valid & ((aw_ahead != {AHEAD_W{1'b0}}) | aw_take) & (~w_valid | w_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid  <= 1'b0;
      aw_ahead <= {AHEAD_W{1'b0}};
    end else begin
      if (~w_valid | w_ready) begin
        w_valid <= w_load;
      end
      aw_ahead <= aw_ahead + {{(AHEAD_W - 1) {1'b0}}, aw_take} - {{(AHEAD_W - 1) {1'b0}}, w_load};
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data <= data_head;
    end
  end

  assign w_strb = {AMV_AXI_STRB_W{1'b1}};

  // Count responses outstanding
  assign pending_next = pending + {{(PENDING_W - 1) {1'b0}}, aw_take} - {{(PENDING_W - 1) {1'b0}}, b_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {PENDING_W{1'b0}};
    end else begin
      pending <= pending_next;
    end
  end

  // Finish the frame after the last response
  assign frame_end = valid_s4 & mark_s4 & last_s4 & ~flush_active & ~bin_done &
                     (out_used == {(OUT_ADDR_W + 1) {1'b0}}) & ~aw_valid & ~w_valid &
                     (pending_next == {PENDING_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_done <= 1'b0;
      bin_dropped <= 1'b0;
      bin_error <= 1'b0;
      bin_count <= {COUNT_W{1'b0}};
      match_total <= {COUNT_W{1'b0}};
    end else begin
      bin_done <= frame_end;
      bin_dropped <= valid_s4 & ~mark_s4 & drop_s4;
      bin_error <= b_valid & (b_resp != AMV_AXI_RESP_OKAY);
      if (frame_end) begin
        bin_count   <= match_total;
        match_total <= {COUNT_W{1'b0}};
      end else if (keep_s4) begin
        match_total <= match_total + 1'b1;
      end
    end
  end

endmodule
