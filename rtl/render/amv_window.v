// Sliding window of panel rows
module amv_window #(
    parameter integer PANEL_W_MAX = 3840,
    parameter integer ADDR_W = 15,
    parameter integer UNITS = 4,
    parameter integer RECORDS = 4,
    parameter integer BANKS = 32,
    parameter integer ROWS = 48,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer QUEUE_PTR_W = 2,
    parameter integer RETIRE_DEPTH = 16,
    parameter integer RETIRE_PTR_W = 4,
    parameter integer BANK_LEVELS = 2,
    parameter integer BANK_GROUP_DEPTH = 2048
) (
    clk,
    rst_n,
    cfg_panel_w,
    cfg_panel_h,
    cfg_m2m,
    cfg_margin,
    win_frame_start,
    win_retire_grant,
    win_discard,
    win_discard_done,
    win_frame_done,
    win_frame_closed,
    win_retire_row,
    win_out_wait,
    win_in_valid,
    win_in_ready,
    win_in_mask,
    win_in_data,
    win_out_valid,
    win_out_ready,
    win_out_data,
    win_sum_in,
    win_sum_retired,
    win_sum_late,
    win_sum_early,
    win_sum_discard,
    win_count_late,
    win_count_early
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer COLS_PER_BANK = 3 * PANEL_W_MAX / BANKS;
  localparam integer DEPTH = ROWS * COLS_PER_BANK;
  localparam integer ROW_W = AMV_PANEL_Y_W;
  localparam integer COL_W = AMV_SUBPIX_X_W;
  localparam integer SLOT_W = 6;
  localparam integer SLOT_COUNT = 1 << SLOT_W;
  localparam integer MARGIN_W = 6;
  localparam integer WEIGHT_W = AMV_WEIGHT_W;
  localparam integer VALUE_W = AMV_VALUE_W;
  localparam integer SUB_W = AMV_RSUM_SUB_W;
  localparam integer SUM_W = AMV_SUM_COUNTER_W;
  localparam integer COUNT_W = AMV_DROP_COUNT_W;
  localparam integer UNIT_W = $clog2(UNITS);
  localparam integer IN_W = RECORDS * AMV_ACC_REC_W;
  localparam integer PAIRS = UNITS * (UNITS - 1) / 2;
  localparam integer PAIRS_W = PAIRS > 0 ? PAIRS : 1;

  // Queue entry: {tag, row, weight, value, bank address}
  localparam integer ENTRY_VALUE_LSB = ADDR_W;
  localparam integer ENTRY_WEIGHT_LSB = ADDR_W + VALUE_W;
  localparam integer ENTRY_ROW_LSB = ADDR_W + VALUE_W + WEIGHT_W;
  localparam integer ENTRY_TAG_BIT = ENTRY_ROW_LSB + ROW_W;
  localparam integer ENTRY_W = ENTRY_TAG_BIT + 1;

  localparam [ROW_W-1:0] ROWS_VALUE = ROWS[ROW_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = ROWS[SLOT_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] COLS_VALUE = COLS_PER_BANK[ADDR_W-1:0];
  localparam [RETIRE_PTR_W:0] RETIRE_FULL = RETIRE_DEPTH[RETIRE_PTR_W:0];
  localparam [BANK_W-1:0] BANK_LAST = BANKS[BANK_W-1:0] - 1'b1;
  localparam integer WRAP_FROM = BANKS - 3;
  localparam [BANK_W-1:0] WRAP_START = WRAP_FROM[BANK_W-1:0];
  // The bank returns the old sums of a clear BANK_LOOP cycles after it issues
  localparam integer BANK_LOOP = 2 * BANK_LEVELS + 3;
  localparam integer DRAIN_W = 4;
  localparam integer DRAIN_CYCLES = BANK_LOOP + 1;
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_CYCLES[DRAIN_W-1:0];
  localparam [2:0] SETTLE_LAST = 3'd4;
  localparam integer DONE_DELAY = 8;

  localparam [1:0] STATE_RUN = 2'd0;
  localparam [1:0] STATE_DRAIN = 2'd1;
  localparam [1:0] STATE_SWEEP = 2'd2;
  localparam [1:0] STATE_HALT = 2'd3;

  `include "amv_row_slot.vh"

  input wire clk;
  input wire rst_n;
  input wire [AMV_PANEL_X_W-1:0] cfg_panel_w;
  input wire [AMV_PANEL_Y_W-1:0] cfg_panel_h;
  input wire cfg_m2m;
  input wire [MARGIN_W-1:0] cfg_margin;
  input wire win_frame_start;
  input wire win_retire_grant;
  input wire win_discard;
  output wire win_discard_done;
  output wire win_frame_done;
  output reg win_frame_closed;
  output wire [AMV_PANEL_Y_W-1:0] win_retire_row;
  output reg win_out_wait;
  input wire [UNITS-1:0] win_in_valid;
  output wire [UNITS-1:0] win_in_ready;
  input wire [UNITS*RECORDS-1:0] win_in_mask;
  input wire [UNITS*IN_W-1:0] win_in_data;
  output reg win_out_valid;
  input wire win_out_ready;
  output reg [AMV_RSUM_W-1:0] win_out_data;
  output wire [AMV_SUM_COUNTER_W-1:0] win_sum_in;
  output wire [AMV_SUM_COUNTER_W-1:0] win_sum_retired;
  output wire [AMV_SUM_COUNTER_W-1:0] win_sum_late;
  output wire [AMV_SUM_COUNTER_W-1:0] win_sum_early;
  output wire [AMV_SUM_COUNTER_W-1:0] win_sum_discard;
  output wire [COUNT_W-1:0] win_count_late;
  output wire [COUNT_W-1:0] win_count_early;

  reg     [                      1:0] state;
  reg                                 alive;
  reg                                 init_sweep;
  reg                                 discard_held;
  reg     [               ADDR_W-1:0] sweep_addr;
  reg     [               ADDR_W-1:0] sweep_col;
  reg     [               SLOT_W-1:0] sweep_slot;
  reg     [                      2:0] sweep_settle;
  wire                                sweep_slot_end;
  wire                                sweep_last_slot;
  reg     [              DRAIN_W-1:0] drain_count;
  reg                                 sweep_done;
  reg     [                ROW_W-1:0] granted_rows;
  wire                                contributions_open;
  wire                                sweeping;

  // Unit ports
  wire    [          UNITS*BANKS-1:0] head_valid;
  wire    [  UNITS*BANKS*ENTRY_W-1:0] head_data;
  reg     [          UNITS*BANKS-1:0] pop;
  // The group, token and tag flags and the selected unit are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire    [                UNITS-1:0] take;
  wire    [        UNITS*RECORDS-1:0] take_mask;
  wire    [ UNITS*RECORDS*BANK_W-1:0] take_bank;
  wire    [UNITS*RECORDS*ENTRY_W-1:0] take_entry;
  wire    [                UNITS-1:0] token_apply;
  wire    [          UNITS*ROW_W-1:0] token_rows;
  wire    [                UNITS-1:0] frame_ended;
  wire    [                UNITS-1:0] expected_tag;
  reg     [               UNIT_W-1:0] sel_unit           [0:BANKS-1];
  // verilator lint_on UNUSEDSIGNAL

  // Retire sequencer
  reg     [                ROW_W-1:0] retire_row;
  reg     [                ROW_W-1:0] retire_pixel;
  reg     [                COL_W-1:0] retire_subpix;
  reg     [               SLOT_W-1:0] retire_slot;
  reg     [               ADDR_W-1:0] retire_base;
  reg     [               ADDR_W-1:0] retire_addr;
  reg     [               ADDR_W-1:0] retire_addr_next;
  reg                                 row_allowed;
  reg                                 frame_open;
  reg                                 retire_issue;
  reg     [                BANKS-1:0] retire_hit;
  reg     [                BANKS-1:0] retire_first;
  reg     [                BANKS-1:0] retire_last;
  reg     [               ADDR_W-1:0] retire_bank_addr   [0:BANKS-1];
  reg     [                BANKS-1:0] credit_free;
  reg     [           RETIRE_PTR_W:0] credit             [0:BANKS-1];
  wire    [                ROW_W-1:0] token_min;
  reg     [                ROW_W-1:0] retire_last_pixel;
  reg     [                  COL_W:0] subpix_count;
  wire    [                ROW_W-1:0] retire_row_next;
  wire                                token_clear_next;
  wire                                row_allowed_next;
  wire                                token_clear;
  wire                                row_waiting;

  // Bank select stage
  reg     [               UNIT_W-1:0] turn               [0:BANKS-1];
  reg     [              PAIRS_W-1:0] ahead              [0:BANKS-1];
  reg     [                BANKS-1:0] pick_valid;
  reg     [               UNIT_W-1:0] pick_unit          [0:BANKS-1];
  reg     [                BANKS-1:0] bank_clear;
  reg     [                BANKS-1:0] sel_valid;
  reg     [                BANKS-1:0] sel_clear;
  reg     [                BANKS-1:0] sel_sweep;
  reg     [                BANKS-1:0] sel_first;
  reg     [                BANKS-1:0] sel_last;
  reg     [              ENTRY_W-1:0] sel_entry          [0:BANKS-1];

  // Bank classify stage
  reg     [                ROW_W-1:0] started            [0:BANKS-1];
  reg     [                ROW_W-1:0] done               [0:BANKS-1];
  reg     [                BANKS-1:0] route_record;
  reg     [                BANKS-1:0] route_late;
  reg     [                BANKS-1:0] route_early;
  reg     [                BANKS-1:0] route_valid;
  reg     [                ROW_W-1:0] route_row          [0:BANKS-1];
  reg     [                BANKS-1:0] op_valid;
  reg     [                BANKS-1:0] op_clear;
  reg     [                BANKS-1:0] op_sweep;
  reg     [               ADDR_W-1:0] op_addr            [0:BANKS-1];
  reg     [             WEIGHT_W-1:0] op_weight          [0:BANKS-1];
  reg     [              VALUE_W-1:0] op_value           [0:BANKS-1];

  // Rows that hold contributions
  reg     [                 ROWS-1:0] row_written;
  wire    [           SLOT_COUNT-1:0] slot_written;
  reg     [                ROW_W-1:0] rows_begun;
  reg                                 begin_pending;
  reg     [               SLOT_W-1:0] begin_slot;
  reg     [                BANKS-1:0] op_mark;
  reg     [               SLOT_W-1:0] op_slot            [0:BANKS-1];

  // Bank outputs and retire queues
  wire    [                BANKS-1:0] old_valid;
  wire    [                BANKS-1:0] old_sweep;
  wire    [           AMV_WSUM_W-1:0] old_weight         [0:BANKS-1];
  wire    [           AMV_VSUM_W-1:0] old_value          [0:BANKS-1];
  wire    [                BANKS-1:0] queue_valid;
  wire    [                BANKS-1:0] queue_in_ready;
  wire    [                SUB_W-1:0] queue_data         [0:BANKS-1];

  // Join
  reg     [                COL_W-1:0] join_subpix;
  reg     [                ROW_W-1:0] join_pixel;
  reg     [                ROW_W-1:0] join_row;
  reg     [                BANKS-1:0] join_hit;
  wire    [               BANK_W-1:0] join_bank;
  wire    [               BANK_W-1:0] join_bank_second;
  wire                                join_ready;
  wire    [                BANKS-1:0] join_pop;
  reg                                 join_frame_done;

  // Frame close
  reg                                 rows_joined;
  reg                                 close_sent;
  reg     [           DONE_DELAY-1:0] close_delay;
  wire                                close_now;

  integer                             bank;
  integer                             record;
  integer                             offset;
  integer                             unit;
  integer                             rival;

  assign contributions_open = alive & (state == STATE_RUN || state == STATE_DRAIN);

  // Read the written flags through a copy that covers every slot number. The slot counter steps
  // past the last slot as the sweep ends, and a read past the end of row_written would be x.
  assign slot_written = {{(SLOT_COUNT - ROWS) {1'b0}}, row_written};

  // Sweep only the slots that hold contributions, after the last records in flight have landed
  assign sweeping = (state == STATE_SWEEP) &
      (init_sweep | ((sweep_settle == SETTLE_LAST) & slot_written[sweep_slot]));
  assign sweep_slot_end = ~sweeping | (sweep_col == COLS_VALUE - 1'b1);
  assign sweep_last_slot = sweep_slot == SLOT_LAST;

  // Register the panel limits, which hold through a frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_last_pixel <= {ROW_W{1'b0}};
      subpix_count <= {(COL_W + 1) {1'b0}};
    end else begin
      retire_last_pixel <= cfg_panel_w - 1'b1;
      subpix_count <= {1'b0, cfg_panel_w, 1'b0} + {2'b00, cfg_panel_w};
    end
  end
  assign win_retire_row = retire_row;

  // Unit ports with their bank queues
  genvar unit_index;
  generate
    for (unit_index = 0; unit_index < UNITS; unit_index = unit_index + 1) begin : g_port
      amv_window_port #(
          .PANEL_W_MAX(PANEL_W_MAX),
          .ADDR_W     (ADDR_W),
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .QUEUE_PTR_W(QUEUE_PTR_W),
          .ENTRY_W    (ENTRY_W),
          .BANKS      (BANKS),
          .BANK_W     (BANK_W),
          .ROWS       (ROWS),
          .RECORDS    (RECORDS),
          .RECORD_W   (AMV_ACC_REC_W),
          .ROW_W      (ROW_W)
      ) u_port (
          .clk         (clk),
          .rst_n       (rst_n),
          .frame_start (win_frame_start),
          .open        (contributions_open),
          .in_valid    (win_in_valid[unit_index]),
          .in_ready    (win_in_ready[unit_index]),
          .in_mask     (win_in_mask[unit_index*RECORDS+:RECORDS]),
          .in_data     (win_in_data[unit_index*IN_W+:IN_W]),
          .pop         (pop[unit_index*BANKS+:BANKS]),
          .head_valid  (head_valid[unit_index*BANKS+:BANKS]),
          .head_data   (head_data[unit_index*BANKS*ENTRY_W+:BANKS*ENTRY_W]),
          .take        (take[unit_index]),
          .take_mask   (take_mask[unit_index*RECORDS+:RECORDS]),
          .take_bank   (take_bank[unit_index*RECORDS*BANK_W+:RECORDS*BANK_W]),
          .take_entry  (take_entry[unit_index*RECORDS*ENTRY_W+:RECORDS*ENTRY_W]),
          .token_apply (token_apply[unit_index]),
          .token_row   (token_rows[unit_index*ROW_W+:ROW_W]),
          .frame_ended (frame_ended[unit_index]),
          .expected_tag(expected_tag[unit_index])
      );
    end
  endgenerate

  // Lowest token row over the units, in a tree of pairs
  reg [ROW_W-1:0] token_tree[0:2*UNITS-2];
  always @(*) begin
    for (offset = 0; offset < UNITS; offset = offset + 1) begin
      token_tree[UNITS-1+offset] = token_rows[offset*ROW_W+:ROW_W];
    end
    for (offset = UNITS - 2; offset >= 0; offset = offset - 1) begin
      token_tree[offset] = token_tree[2*offset+1] < token_tree[2*offset+2] ? token_tree[2*offset+1] :
          token_tree[2*offset+2];
    end
  end
  assign token_min = token_tree[0];

  // Decide a cycle ahead whether the next row may start, so that the decision does not sit in
  // front of the bank select. Token rows and grants only grow within a frame, so the answer is at
  // worst a cycle late.
  assign retire_row_next = (retire_issue && retire_pixel == retire_last_pixel) ? retire_row + 1'b1 :
      retire_row;
  assign token_clear_next = {1'b0, retire_row_next} + {7'd0, cfg_margin} < {1'b0, token_min};
  assign row_allowed_next = (retire_row_next < cfg_panel_h) & token_clear_next &
      (cfg_m2m | (granted_rows > retire_row_next));

  // Retire nothing before the first frame start, because the frame settings are not yet valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
    end else if (win_frame_start) begin
      frame_open <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_allowed <= 1'b0;
    end else if (win_frame_start) begin
      row_allowed <= 1'b0;
    end else begin
      row_allowed <= row_allowed_next & frame_open;
    end
  end

  // Count the cycles in which a granted row waits only on the tokens
  assign token_clear = {1'b0, retire_row} + {7'd0, cfg_margin} < {1'b0, token_min};
  assign row_waiting = frame_open && !cfg_m2m && state == STATE_RUN && alive && retire_pixel == {ROW_W{1'b0}} &&
      retire_row < cfg_panel_h && granted_rows > retire_row && !token_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_out_wait <= 1'b0;
    end else begin
      win_out_wait <= row_waiting & ~win_frame_start;
    end
  end

  // Banks, addresses and end flags of the next retired pixel
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      credit_free[bank] = credit[bank] < RETIRE_FULL;
      retire_hit[bank] = 1'b0;
      retire_first[bank] = 1'b0;
      retire_last[bank] = 1'b0;
      retire_bank_addr[bank] = retire_addr;
    end
    retire_issue = (state == STATE_RUN || state == STATE_DRAIN) & alive & row_allowed;
    for (offset = 0; offset < 3; offset = offset + 1) begin : subpixels
      reg [BANK_W-1:0] target;
      reg wrapped;
      target = retire_subpix[BANK_W-1:0] + offset[BANK_W-1:0];
      wrapped = retire_subpix[BANK_W-1:0] > BANK_LAST - offset[BANK_W-1:0];
      retire_hit[target] = 1'b1;
      retire_first[target] = retire_subpix[COL_W-1:BANK_W] == {(COL_W - BANK_W) {1'b0}} & ~wrapped;
      retire_last[target] = {1'b0, retire_subpix} + BANKS[COL_W:0] + offset[COL_W:0] >= subpix_count;
      retire_bank_addr[target] = wrapped ? retire_addr_next : retire_addr;
      if (!credit_free[target]) begin
        retire_issue = 1'b0;
      end
    end
    if (state == STATE_DRAIN && retire_pixel == {ROW_W{1'b0}}) begin
      retire_issue = 1'b0;
    end
  end

  // Order the units of a round robin from a first one, with one bit for each pair of units v < u
  // that is set when v comes ahead of u
  function automatic [PAIRS_W-1:0] unit_order;
    input [UNIT_W-1:0] first;
    integer ahead_unit;
    integer behind_unit;
    integer pair;
    reg [UNIT_W-1:0] ahead_place;
    reg [UNIT_W-1:0] behind_place;
    begin
      unit_order = {PAIRS_W{1'b0}};
      pair = 0;
      for (behind_unit = 1; behind_unit < UNITS; behind_unit = behind_unit + 1) begin
        for (ahead_unit = 0; ahead_unit < behind_unit; ahead_unit = ahead_unit + 1) begin
          ahead_place = ahead_unit[UNIT_W-1:0] - first;
          behind_place = behind_unit[UNIT_W-1:0] - first;
          unit_order[pair] = ahead_place < behind_place;
          pair = pair + 1;
        end
      end
    end
  endfunction

  // Tell whether one unit comes ahead of another in such an order
  function automatic unit_ahead;
    input [PAIRS_W-1:0] order;
    input integer ahead_unit;
    input integer behind_unit;
    begin
      if (ahead_unit < behind_unit) begin
        unit_ahead = order[behind_unit*(behind_unit-1)/2+ahead_unit];
      end else begin
        unit_ahead = ~order[ahead_unit*(ahead_unit-1)/2+behind_unit];
      end
    end
  endfunction

  // Select one operation a bank: the sweep, then a retire, then the unit queues in turn
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_clear[bank] = sweeping | (retire_issue & retire_hit[bank]);
      pick_valid[bank] = 1'b0;
      pick_unit[bank]  = turn[bank];
      for (offset = UNITS - 1; offset >= 0; offset = offset - 1) begin : candidates
        reg [UNIT_W-1:0] candidate;
        candidate = turn[bank] + offset[UNIT_W-1:0];
        if (head_valid[candidate*BANKS+bank]) begin
          pick_valid[bank] = 1'b1;
          pick_unit[bank]  = candidate;
        end
      end
    end
  end

  // Pop a head when no valid head comes ahead of it in the bank's registered order. The order is
  // kept beside the turn so that the heads reach the pops through two gate levels, where the turn
  // would take an adder and a priority chain.
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin : pops
        reg outranked;
        outranked = 1'b0;
        for (rival = 0; rival < UNITS; rival = rival + 1) begin
          if (rival != unit && head_valid[rival*BANKS+bank] && unit_ahead(ahead[bank], rival, unit)) begin
            outranked = 1'b1;
          end
        end
        pop[unit*BANKS+bank] = head_valid[unit*BANKS+bank] & ~bank_clear[bank] & ~outranked;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= {BANKS{1'b0}};
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        turn[bank]  <= {UNIT_W{1'b0}};
        ahead[bank] <= unit_order({UNIT_W{1'b0}});
      end
    end else begin
      sel_valid <= bank_clear | pick_valid;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (pick_valid[bank] && !bank_clear[bank]) begin
          turn[bank]  <= pick_unit[bank] + 1'b1;
          ahead[bank] <= unit_order(pick_unit[bank] + 1'b1);
        end
      end
    end
  end

  always @(posedge clk) begin
    sel_clear <= bank_clear;
    sel_sweep <= {BANKS{sweeping}};
    sel_first <= retire_first;
    sel_last  <= retire_last;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      sel_unit[bank] <= pick_unit[bank];
      if (sweeping) begin
        sel_entry[bank] <= {{(ENTRY_W - ADDR_W) {1'b0}}, sweep_addr};
      end else if (bank_clear[bank]) begin
        sel_entry[bank] <= {
          1'b0, retire_row, {(WEIGHT_W + VALUE_W) {1'b0}}, retire_bank_addr[bank]
        };
      end else begin
        sel_entry[bank] <= head_data[(pick_unit[bank]*BANKS+bank)*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Classify each selected record against the rows its bank has started and finished
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      route_row[bank] = sel_entry[bank][ENTRY_ROW_LSB+:ROW_W];
      route_record[bank] = sel_valid[bank] & ~sel_clear[bank];
      route_late[bank] = route_record[bank] & (route_row[bank] < started[bank]);
      route_early[bank] = route_record[bank] & ~route_late[bank] &
          ({1'b0, route_row[bank]} >= {1'b0, done[bank]} + {1'b0, ROWS_VALUE});
      route_valid[bank] = sel_valid[bank] & ~route_late[bank] & ~route_early[bank];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= {BANKS{1'b0}};
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        started[bank] <= {ROW_W{1'b0}};
        done[bank] <= {ROW_W{1'b0}};
      end
    end else begin
      op_valid <= route_valid;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (win_frame_start) begin
          started[bank] <= {ROW_W{1'b0}};
          done[bank] <= {ROW_W{1'b0}};
        end else if (sel_valid[bank] && sel_clear[bank] && !sel_sweep[bank]) begin
          if (sel_first[bank]) begin
            started[bank] <= route_row[bank] + 1'b1;
          end
          if (sel_last[bank]) begin
            done[bank] <= route_row[bank] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    op_clear <= sel_clear;
    op_sweep <= sel_sweep;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      op_slot[bank]   <= amv_row_slot(route_row[bank]);
      op_addr[bank]   <= sel_entry[bank][ADDR_W-1:0];
      op_weight[bank] <= sel_entry[bank][ENTRY_WEIGHT_LSB+:WEIGHT_W];
      op_value[bank]  <= sel_entry[bank][ENTRY_VALUE_LSB+:VALUE_W];
    end
  end

  // Mark a record's row as written unless that row's retire has begun. Such a record reaches its
  // bank ahead of the bank's clear of the row, and its flag would outlive the row.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_mark <= {BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        op_mark[bank] <= route_valid[bank] & route_record[bank] & (route_row[bank] >= rows_begun);
      end
    end
  end

  // Written flag per row slot: set by an applied record, reset by the row's retire or the sweep.
  // The retire resets the flag a cycle late, after every record marked before it has landed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_written <= {ROWS{1'b0}};
      rows_begun <= {ROW_W{1'b0}};
      begin_pending <= 1'b0;
      begin_slot <= {SLOT_W{1'b0}};
    end else begin
      begin_pending <= retire_issue & (retire_pixel == {ROW_W{1'b0}});
      if (retire_issue && retire_pixel == {ROW_W{1'b0}}) begin
        begin_slot <= retire_slot;
      end
      if (win_frame_start) begin
        rows_begun <= {ROW_W{1'b0}};
      end else if (retire_issue && retire_pixel == {ROW_W{1'b0}}) begin
        rows_begun <= retire_row + 1'b1;
      end
      // The mark is loaded from route_valid as op_valid is, so it alone tells an applied record.
      // Leaving op_valid out keeps its fan-out to the bank RAM's read enable small.
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (op_mark[bank]) begin
          row_written[op_slot[bank]] <= 1'b1;
        end
      end
      if (begin_pending) begin
        row_written[begin_slot] <= 1'b0;
      end
      if (state == STATE_SWEEP && sweep_settle == SETTLE_LAST && sweep_slot_end) begin
        row_written[sweep_slot] <= 1'b0;
      end
    end
  end

  // Banks and their retire queues
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      amv_window_bank #(
          .DEPTH      (DEPTH),
          .ADDR_W     (ADDR_W),
          .LEVELS     (BANK_LEVELS),
          .GROUP_DEPTH(BANK_GROUP_DEPTH)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .op_valid  (op_valid[bank_index]),
          .op_clear  (op_clear[bank_index]),
          .op_sweep  (op_sweep[bank_index]),
          .op_addr   (op_addr[bank_index]),
          .op_weight (op_weight[bank_index]),
          .op_value  (op_value[bank_index]),
          .old_valid (old_valid[bank_index]),
          .old_sweep (old_sweep[bank_index]),
          .old_weight(old_weight[bank_index]),
          .old_value (old_value[bank_index])
      );

      amv_sync_fifo #(
          .WIDTH (SUB_W),
          .DEPTH (RETIRE_DEPTH),
          .ADDR_W(RETIRE_PTR_W)
      ) u_retire_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (old_valid[bank_index] & ~old_sweep[bank_index]),
          .in_ready (queue_in_ready[bank_index]),
          .in_data  ({old_value[bank_index], old_weight[bank_index]}),
          .out_valid(queue_valid[bank_index]),
          .out_ready(join_pop[bank_index]),
          .out_data (queue_data[bank_index]),
          .level    ()
      );
    end
  endgenerate

  // A retire waits for a queue credit, so no retire queue is pushed while full
  wire unused_queue_ready;
  assign unused_queue_ready = ^queue_in_ready;

  // Retire sequencer, sweep and frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      state <= STATE_SWEEP;
      init_sweep <= 1'b1;
      retire_row <= {ROW_W{1'b0}};
      retire_pixel <= {ROW_W{1'b0}};
      retire_subpix <= {COL_W{1'b0}};
      retire_slot <= {SLOT_W{1'b0}};
      retire_base <= {ADDR_W{1'b0}};
      retire_addr <= {ADDR_W{1'b0}};
      retire_addr_next <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
      granted_rows <= {ROW_W{1'b0}};
      sweep_addr <= {ADDR_W{1'b0}};
      sweep_col <= {ADDR_W{1'b0}};
      sweep_slot <= {SLOT_W{1'b0}};
      sweep_settle <= SETTLE_LAST;
      drain_count <= {DRAIN_W{1'b0}};
      sweep_done <= 1'b0;
      discard_held <= 1'b0;
    end else begin
      alive <= 1'b1;
      sweep_done <= 1'b0;

      // Keep a discard that comes during the sweep after a reset, which ignores the frame start,
      // and take it once the window runs. Dropping it would leave the frame without its end.
      if (state == STATE_RUN) begin
        discard_held <= 1'b0;
      end else if (win_discard) begin
        discard_held <= 1'b1;
      end
      if (win_retire_grant) begin
        granted_rows <= granted_rows + 1'b1;
      end

      // Step the retire pixel, and the row and its slot base after the last pixel
      if (retire_issue) begin
        if (retire_pixel == retire_last_pixel) begin
          retire_pixel <= {ROW_W{1'b0}};
          retire_subpix <= {COL_W{1'b0}};
          retire_row <= retire_row + 1'b1;
          if (retire_slot == SLOT_LAST) begin
            retire_slot <= {SLOT_W{1'b0}};
            retire_base <= {ADDR_W{1'b0}};
            retire_addr <= {ADDR_W{1'b0}};
            retire_addr_next <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
          end else begin
            retire_slot <= retire_slot + 1'b1;
            retire_base <= retire_base + COLS_VALUE;
            retire_addr <= retire_base + COLS_VALUE;
            retire_addr_next <= retire_base + COLS_VALUE + 1'b1;
          end
        end else begin
          retire_pixel  <= retire_pixel + 1'b1;
          retire_subpix <= retire_subpix + {{(COL_W - 2) {1'b0}}, 2'd3};
          if (retire_subpix[BANK_W-1:0] >= WRAP_START) begin
            retire_addr <= retire_addr_next;
            retire_addr_next <= retire_addr_next + 1'b1;
          end
        end
      end

      case (state)
        STATE_RUN: begin
          if (win_discard || discard_held) begin
            state <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (retire_pixel == {ROW_W{1'b0}} && (&frame_ended)) begin
            state <= STATE_SWEEP;
            sweep_addr <= {ADDR_W{1'b0}};
            sweep_col <= {ADDR_W{1'b0}};
            sweep_slot <= {SLOT_W{1'b0}};
            sweep_settle <= 3'd0;
          end
        end
        // Step through the row slots, one address a cycle in a written slot and one cycle for any other
        STATE_SWEEP: begin
          if (sweep_settle != SETTLE_LAST) begin
            sweep_settle <= sweep_settle + 1'b1;
          end else if (sweep_slot_end) begin
            sweep_col  <= {ADDR_W{1'b0}};
            sweep_slot <= sweep_slot + 1'b1;
            sweep_addr <= sweeping ? sweep_addr + 1'b1 : sweep_addr + COLS_VALUE;
            if (sweep_last_slot) begin
              state <= STATE_HALT;
              drain_count <= {DRAIN_W{1'b0}};
            end
          end else begin
            sweep_col  <= sweep_col + 1'b1;
            sweep_addr <= sweep_addr + 1'b1;
          end
        end
        default: begin
          if (drain_count != {DRAIN_W{1'b1}}) begin
            drain_count <= drain_count + 1'b1;
          end
          if (drain_count == DRAIN_LAST && init_sweep) begin
            state <= STATE_RUN;
            init_sweep <= 1'b0;
          end else if (drain_count == DRAIN_LAST) begin
            sweep_done <= 1'b1;
          end
        end
      endcase

      if (win_frame_start && !init_sweep) begin
        state <= STATE_RUN;
        retire_row <= {ROW_W{1'b0}};
        retire_pixel <= {ROW_W{1'b0}};
        retire_subpix <= {COL_W{1'b0}};
        retire_slot <= {SLOT_W{1'b0}};
        retire_base <= {ADDR_W{1'b0}};
        retire_addr <= {ADDR_W{1'b0}};
        retire_addr_next <= {{(ADDR_W - 1) {1'b0}}, 1'b1};
        granted_rows <= {ROW_W{1'b0}};
      end
    end
  end

  // Join three subpixels into one pixel toward the normalizer
  assign join_bank = join_subpix[BANK_W-1:0];
  assign join_bank_second = join_bank + 1'b1;

  always @(*) begin
    join_hit = {BANKS{1'b0}};
    for (offset = 0; offset < 3; offset = offset + 1) begin
      join_hit[join_bank+offset[BANK_W-1:0]] = 1'b1;
    end
  end

  assign join_ready = ((queue_valid & join_hit) == join_hit) & (~win_out_valid | win_out_ready);
  assign join_pop   = join_ready ? join_hit : {BANKS{1'b0}};

  // Take a credit at issue and return it when the joined pixel leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        credit[bank] <= {(RETIRE_PTR_W + 1) {1'b0}};
      end
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        credit[bank] <= credit[bank] + {{RETIRE_PTR_W{1'b0}}, retire_issue & retire_hit[bank]} -
            {{RETIRE_PTR_W{1'b0}}, join_pop[bank]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_out_valid <= 1'b0;
      join_subpix <= {COL_W{1'b0}};
      join_pixel <= {ROW_W{1'b0}};
      join_row <= {ROW_W{1'b0}};
      join_frame_done <= 1'b0;
    end else begin
      join_frame_done <= 1'b0;
      if (~win_out_valid | win_out_ready) begin
        win_out_valid <= join_ready;
      end
      if (join_ready) begin
        if (join_pixel == retire_last_pixel) begin
          join_pixel <= {ROW_W{1'b0}};
          join_subpix <= {COL_W{1'b0}};
          join_row <= join_row + 1'b1;
          if (join_row == cfg_panel_h - 1'b1) begin
            join_frame_done <= 1'b1;
          end
        end else begin
          join_pixel  <= join_pixel + 1'b1;
          join_subpix <= join_subpix + {{(COL_W - 2) {1'b0}}, 2'd3};
        end
      end
      if (win_frame_start) begin
        join_subpix <= {COL_W{1'b0}};
        join_pixel <= {ROW_W{1'b0}};
        join_row <= {ROW_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (join_ready) begin
      win_out_data <= {
        join_pixel == retire_last_pixel,
        join_pixel == {ROW_W{1'b0}} && join_row == {ROW_W{1'b0}},
        queue_data[join_bank_second+1'b1],
        queue_data[join_bank_second],
        queue_data[join_bank]
      };
    end
  end

  // Close the frame once its last pixel has left and every unit's frame-end token has been
  // applied. Below the panel the tokens can come long after the last pixel, and the records ahead
  // of them are still dropped as late. The pulse is delayed as the end pulses of the sums are.
  assign close_now = (rows_joined | join_frame_done) & (&frame_ended) & ~close_sent &
      (state == STATE_RUN) & alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_joined <= 1'b0;
      close_sent <= 1'b0;
      close_delay <= {DONE_DELAY{1'b0}};
      win_frame_closed <= 1'b0;
    end else if (win_frame_start) begin
      rows_joined <= 1'b0;
      close_sent <= 1'b0;
      close_delay <= {DONE_DELAY{1'b0}};
      win_frame_closed <= 1'b0;
    end else begin
      rows_joined <= rows_joined | join_frame_done;
      close_sent <= close_sent | close_now;
      close_delay <= {close_delay[DONE_DELAY-2:0], close_now};
      win_frame_closed <= close_delay[DONE_DELAY-1];
    end
  end

  // Weight sums and drop counts
  reg [UNITS*RECORDS*WEIGHT_W-1:0] taken_weights;
  reg [        BANKS*WEIGHT_W-1:0] late_weights;
  reg [        BANKS*WEIGHT_W-1:0] early_weights;
  reg [      BANKS*AMV_WSUM_W-1:0] sweep_weights;
  reg [          3*AMV_WSUM_W-1:0] retired_weights;

  // Gather the weights of each event
  always @(*) begin
    for (record = 0; record < UNITS * RECORDS; record = record + 1) begin
      taken_weights[record*WEIGHT_W+:WEIGHT_W] = take_mask[record] ?
          take_entry[record*ENTRY_W+ENTRY_WEIGHT_LSB+:WEIGHT_W] : {WEIGHT_W{1'b0}};
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      late_weights[bank*WEIGHT_W+:WEIGHT_W] = route_late[bank] ?
          sel_entry[bank][ENTRY_WEIGHT_LSB+:WEIGHT_W] : {WEIGHT_W{1'b0}};
      early_weights[bank*WEIGHT_W+:WEIGHT_W] = route_early[bank] ?
          sel_entry[bank][ENTRY_WEIGHT_LSB+:WEIGHT_W] : {WEIGHT_W{1'b0}};
      sweep_weights[bank*AMV_WSUM_W+:AMV_WSUM_W] = (old_valid[bank] && old_sweep[bank] && !init_sweep) ?
          old_weight[bank] : {AMV_WSUM_W{1'b0}};
    end
    for (offset = 0; offset < 3; offset = offset + 1) begin
      retired_weights[offset*AMV_WSUM_W+:AMV_WSUM_W] = join_ready ?
          queue_data[join_bank+offset[BANK_W-1:0]][AMV_WSUM_W-1:0] : {AMV_WSUM_W{1'b0}};
    end
  end

  amv_window_sums #(
      .TAKEN_COUNT(UNITS * RECORDS),
      .BANKS      (BANKS),
      .WEIGHT_W   (WEIGHT_W),
      .WSUM_W     (AMV_WSUM_W),
      .SUM_W      (SUM_W),
      .COUNT_W    (COUNT_W),
      .DONE_DELAY (DONE_DELAY)
  ) u_sums (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (win_frame_start),
      .taken_weights   (taken_weights),
      .late_weights    (late_weights),
      .early_weights   (early_weights),
      .late_drops      (route_late),
      .early_drops     (route_early),
      .sweep_weights   (sweep_weights),
      .retired_weights (retired_weights),
      .frame_end       (join_frame_done),
      .sweep_end       (sweep_done),
      .win_sum_in      (win_sum_in),
      .win_sum_retired (win_sum_retired),
      .win_sum_late    (win_sum_late),
      .win_sum_early   (win_sum_early),
      .win_sum_discard (win_sum_discard),
      .win_count_late  (win_count_late),
      .win_count_early (win_count_early),
      .win_frame_done  (win_frame_done),
      .win_discard_done(win_discard_done)
  );

endmodule
