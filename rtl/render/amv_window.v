// Sliding window of panel rows
module amv_window #(
    parameter integer PANEL_W_MAX = 3840,
    parameter integer ADDR_W = 16,
    parameter integer QUEUE_DEPTH = 8,
    parameter integer QUEUE_ADDR_W = 3
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  11:0] cfg_panel_w,
    input  wire [  11:0] cfg_panel_h,
    input  wire          cfg_m2m,
    input  wire [   5:0] cfg_margin,
    input  wire          win_frame_start,
    input  wire          win_retire_grant,
    input  wire          win_discard,
    output reg           win_discard_done,
    output reg           win_frame_done,
    output reg           win_out_wait,
    output wire [  11:0] win_retire_row,
    input  wire [   3:0] win_in_valid,
    output wire [   3:0] win_in_ready,
    input  wire [ 275:0] win_in_data,
    output reg           win_out_valid,
    input  wire          win_out_ready,
    output reg  [ 175:0] win_out_data,
    output reg  [  47:0] win_sum_in,
    output reg  [  47:0] win_sum_retired,
    output reg  [  47:0] win_sum_late,
    output reg  [  47:0] win_sum_early,
    output reg  [  47:0] win_sum_discard,
    output reg  [  31:0] win_count_late,
    output reg  [  31:0] win_count_early
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam integer UNITS = AMV_RENDER_UNITS;
  localparam integer BANKS = AMV_WINDOW_BANKS;
  localparam integer ROWS = AMV_WINDOW_ROWS;
  localparam integer COLS_PER_BANK = 3 * PANEL_W_MAX / BANKS;
  localparam integer DEPTH = ROWS * COLS_PER_BANK;
  localparam integer ROW_W = AMV_PANEL_Y_W;
  localparam integer COL_W = AMV_SUBPIX_X_W;
  localparam integer SUB_W = AMV_RSUM_SUB_W;
  localparam [ROW_W-1:0] ROWS_VALUE = ROWS[ROW_W-1:0];
  localparam [QUEUE_ADDR_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_ADDR_W:0];
  localparam integer SWEEP_LAST = DEPTH - 1;

  localparam [1:0] STATE_RUN = 2'd0;
  localparam [1:0] STATE_DRAIN = 2'd1;
  localparam [1:0] STATE_SWEEP = 2'd2;
  localparam [1:0] STATE_HALT = 2'd3;

  // Slot of a row, row mod 48
  function automatic [5:0] row_slot;
    input [ROW_W-1:0] row;
    reg [3:0] digit_sum;
    reg [1:0] high_mod3;
    integer digit;
    begin
      digit_sum = 4'd0;
      for (digit = 0; digit < 4; digit = digit + 1) begin
        digit_sum = digit_sum + {2'b00, row[4+2*digit+:2]};
      end
      high_mod3 = (digit_sum >= 4'd12) ? 2'd0 : (digit_sum >= 4'd9) ? digit_sum[1:0] - 2'd1 :
                  (digit_sum >= 4'd6) ? digit_sum[1:0] - 2'd2 : (digit_sum >= 4'd3) ? digit_sum[1:0] - 2'd3 :
                  digit_sum[1:0];
      row_slot = {high_mod3, row[3:0]};
    end
  endfunction

  function automatic [ADDR_W-1:0] bank_addr;
    input [ROW_W-1:0] row;
    input [COL_W-5:0] col_group;
    begin
      bank_addr = row_slot(row) * COLS_PER_BANK[ADDR_W-1:0] + {{(ADDR_W - COL_W + 4) {1'b0}}, col_group};
    end
  endfunction

  reg  [           1:0] state;
  reg                   alive;
  reg  [     ROW_W-1:0] retire_row;
  reg  [     ROW_W-1:0] retire_pixel;
  reg  [           3:0] retire_bank;
  reg  [     ROW_W-1:0] granted_rows;
  reg  [     ROW_W-1:0] token_row     [0:UNITS-1];
  reg  [     ROW_W-1:0] started       [0:BANKS-1];
  reg  [     ROW_W-1:0] done          [0:BANKS-1];
  reg  [QUEUE_ADDR_W:0] credit        [0:BANKS-1];
  reg  [  ADDR_W-1:0]   sweep_addr;
  reg  [           2:0] drain_count;
  reg  [           2:0] settle_count;
  reg                   init_sweep;
  reg                   sweep_done;
  reg                   join_frame_done;

  wire [     ROW_W-1:0] token_min;
  wire [     ROW_W-1:0] retire_row_next;
  wire                  row_allowed_next;
  wire                  row_reached;
  wire                  row_granted;
  wire                  tokens_ended;
  reg                   row_allowed;
  reg                   retire_issue;
  reg  [     BANKS-1:0] retire_bank_hit;
  reg  [     COL_W-1:0] retire_col      [0:BANKS-1];
  wire [     COL_W-1:0] retire_subpix;

  reg  [     BANKS-1:0] route_valid;
  reg  [     BANKS-1:0] route_clear;
  reg  [    ADDR_W-1:0] route_addr      [0:BANKS-1];
  reg  [          15:0] route_weight    [0:BANKS-1];
  reg  [          25:0] route_value     [0:BANKS-1];
  reg  [     BANKS-1:0] op_valid;
  reg  [     BANKS-1:0] op_clear;
  reg  [    ADDR_W-1:0] op_addr         [0:BANKS-1];
  reg  [          15:0] op_weight       [0:BANKS-1];
  reg  [          25:0] op_value        [0:BANKS-1];
  wire [     UNITS-1:0] unit_valid;
  wire [AMV_CONTRIB_W-1:0] unit_record  [0:UNITS-1];
  wire [    ADDR_W-1:0] unit_addr       [0:UNITS-1];
  reg  [     UNITS-1:0] unit_take;
  reg  [     UNITS-1:0] unit_late;
  reg  [     UNITS-1:0] unit_early;
  reg  [           3:0] unit_bank;
  reg  [     BANKS-1:0] bank_busy;

  wire [     BANKS-1:0] old_valid;
  wire [          23:0] old_weight      [0:BANKS-1];
  wire [          33:0] old_value       [0:BANKS-1];
  wire [     BANKS-1:0] queue_valid;
  wire [     BANKS-1:0] queue_ready;
  wire [ SUB_W-1:0]     queue_data      [0:BANKS-1];
  wire [     BANKS-1:0] queue_in_ready;

  wire                  contributions_open;
  wire [     ROW_W-1:0] retire_last_pixel;
  wire [          13:0] subpix_count;

  integer unit;
  integer bank;

  assign retire_last_pixel = cfg_panel_w - 1'b1;
  assign subpix_count = {cfg_panel_w, 1'b0} + {2'b00, cfg_panel_w};
  assign retire_subpix = {retire_pixel, 1'b0} + {2'b00, retire_pixel};
  assign contributions_open = alive & (state == STATE_RUN || state == STATE_DRAIN);
  assign win_retire_row = retire_row;

  // Lowest token row over the units
  assign token_min = (token_row[0] < token_row[1] ? token_row[0] : token_row[1]) <
                     (token_row[2] < token_row[3] ? token_row[2] : token_row[3]) ?
                     (token_row[0] < token_row[1] ? token_row[0] : token_row[1]) :
                     (token_row[2] < token_row[3] ? token_row[2] : token_row[3]);

  // Decide a cycle ahead whether the next row to retire may start, so that the decision does not
  // sit in front of the crossbar. Token rows and grants only grow within a frame, so the answer is
  // at worst a cycle late.
  assign retire_row_next = (retire_issue && retire_pixel == retire_last_pixel) ? retire_row + 1'b1 :
                           retire_row;
  // A row retires only behind every unit's token, and inline only once the output has granted it
  assign row_reached = {1'b0, retire_row_next} + {7'd0, cfg_margin} < {1'b0, token_min};
  assign row_granted = cfg_m2m | (granted_rows > retire_row_next);
  assign row_allowed_next = (retire_row_next < cfg_panel_h) & row_reached & row_granted;
  assign tokens_ended = (token_min == {ROW_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_allowed  <= 1'b0;
      win_out_wait <= 1'b0;
    end else if (win_frame_start) begin
      row_allowed  <= 1'b0;
      win_out_wait <= 1'b0;
    end else begin
      row_allowed <= row_allowed_next;
      win_out_wait <= ~cfg_m2m & alive & (state == STATE_RUN) & (retire_row_next < cfg_panel_h) &
          (granted_rows > retire_row_next) & ~row_reached;
    end
  end

  // Choose the banks of the next retired pixel
  always @(*) begin
    retire_bank_hit = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      retire_col[bank] = {COL_W{1'b0}};
    end
    // Bank numbers wrap at 16 in the 4-bit sum
    for (unit = 0; unit < 3; unit = unit + 1) begin
      retire_bank_hit[retire_bank+unit[3:0]] = 1'b1;
      retire_col[retire_bank+unit[3:0]] = retire_subpix + unit[COL_W-1:0];
    end
    retire_issue = (state == STATE_RUN || state == STATE_DRAIN) & alive & row_allowed;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (retire_bank_hit[bank] && credit[bank] >= QUEUE_FULL) begin
        retire_issue = 1'b0;
      end
    end
    if (state == STATE_DRAIN && retire_pixel == {ROW_W{1'b0}}) begin
      retire_issue = 1'b0;
    end
  end

  // Register each unit stream with its bank address worked out ahead
  genvar unit_index;
  generate
    for (unit_index = 0; unit_index < UNITS; unit_index = unit_index + 1) begin : g_unit
      wire [AMV_CONTRIB_W-1:0] in_record;

      assign in_record = win_in_data[unit_index*AMV_CONTRIB_W+:AMV_CONTRIB_W];

      amv_reg_slice #(
          .WIDTH(ADDR_W + AMV_CONTRIB_W)
      ) u_in_slice (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (win_in_valid[unit_index]),
          .in_ready (win_in_ready[unit_index]),
          .in_data  ({bank_addr(in_record[AMV_CONTRIB_ROW_LSB+:ROW_W], in_record[COL_W-1:4]), in_record}),
          .out_valid(unit_valid[unit_index]),
          .out_ready(unit_take[unit_index]),
          .out_data ({unit_addr[unit_index], unit_record[unit_index]})
      );
    end
  endgenerate

  // Route retire, sweep and unit operations to the banks
  always @(*) begin
    bank_busy = {BANKS{1'b0}};
    unit_take = {UNITS{1'b0}};
    unit_late = {UNITS{1'b0}};
    unit_early = {UNITS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      route_valid[bank] = 1'b0;
      route_clear[bank] = 1'b0;
      route_addr[bank] = bank_addr(retire_row, retire_col[bank][COL_W-1:4]);
      route_weight[bank] = 16'd0;
      route_value[bank] = 26'd0;
      if (state == STATE_SWEEP) begin
        route_valid[bank] = 1'b1;
        route_clear[bank] = 1'b1;
        route_addr[bank] = sweep_addr;
        bank_busy[bank] = 1'b1;
      end else if (retire_issue && retire_bank_hit[bank]) begin
        route_valid[bank] = 1'b1;
        route_clear[bank] = 1'b1;
        bank_busy[bank] = 1'b1;
      end
    end
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      unit_bank = unit_record[unit][3:0];
      if (unit_valid[unit] && contributions_open) begin
        if (unit_record[unit][AMV_CONTRIB_EOR_BIT]) begin
          unit_take[unit] = 1'b1;
        end else if (!bank_busy[unit_bank]) begin
          bank_busy[unit_bank] = 1'b1;
          unit_take[unit] = 1'b1;
          if (unit_record[unit][AMV_CONTRIB_ROW_LSB+:ROW_W] < started[unit_bank]) begin
            unit_late[unit] = 1'b1;
          end else if ({1'b0, unit_record[unit][AMV_CONTRIB_ROW_LSB+:ROW_W]} >=
                       {1'b0, done[unit_bank]} + {1'b0, ROWS_VALUE}) begin
            unit_early[unit] = 1'b1;
          end else begin
            route_valid[unit_bank] = 1'b1;
            route_addr[unit_bank] = unit_addr[unit];
            route_weight[unit_bank] = unit_record[unit][AMV_CONTRIB_WEIGHT_LSB+:16];
            route_value[unit_bank] = unit_record[unit][AMV_CONTRIB_VALUE_LSB+:26];
          end
        end
      end
    end
  end

  // Register the routed operations in front of the banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= {BANKS{1'b0}};
    end else begin
      op_valid <= route_valid;
    end
  end

  always @(posedge clk) begin
    op_clear <= route_clear;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      op_addr[bank]   <= route_addr[bank];
      op_weight[bank] <= route_weight[bank];
      op_value[bank]  <= route_value[bank];
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      amv_window_bank #(
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .op_valid  (op_valid[bank_index]),
          .op_clear  (op_clear[bank_index]),
          .op_addr   (op_addr[bank_index]),
          .op_weight (op_weight[bank_index]),
          .op_value  (op_value[bank_index]),
          .old_valid (old_valid[bank_index]),
          .old_weight(old_weight[bank_index]),
          .old_value (old_value[bank_index])
      );

      // Queue retired sums; sweep reads bypass it
      amv_sync_fifo #(
          .WIDTH (SUB_W),
          .DEPTH (QUEUE_DEPTH),
          .ADDR_W(QUEUE_ADDR_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (old_valid[bank_index] & (state != STATE_SWEEP) & (state != STATE_HALT)),
          .in_ready (queue_in_ready[bank_index]),
          .in_data  ({old_value[bank_index], old_weight[bank_index]}),
          .out_valid(queue_valid[bank_index]),
          .out_ready(queue_ready[bank_index]),
          .out_data (queue_data[bank_index]),
          .level    ()
      );
    end
  endgenerate

  // A retire waits for a queue credit, so no queue is pushed while full and their ready is not read
  wire unused_queue_ready;
  assign unused_queue_ready = ^queue_in_ready;

  // Retire sequencer, discard sweep and row counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      state <= STATE_SWEEP;
      init_sweep <= 1'b1;
      retire_row <= {ROW_W{1'b0}};
      retire_pixel <= {ROW_W{1'b0}};
      retire_bank <= 4'd0;
      granted_rows <= {ROW_W{1'b0}};
      sweep_addr <= {ADDR_W{1'b0}};
      drain_count <= 3'd0;
      settle_count <= 3'd0;
      sweep_done <= 1'b0;
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        token_row[unit] <= {ROW_W{1'b0}};
      end
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        started[bank] <= {ROW_W{1'b0}};
        done[bank] <= {ROW_W{1'b0}};
      end
    end else begin
      alive <= 1'b1;
      sweep_done <= 1'b0;
      if (win_retire_grant) begin
        granted_rows <= granted_rows + 1'b1;
      end
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        if (unit_take[unit] && unit_record[unit][AMV_CONTRIB_EOR_BIT]) begin
          token_row[unit] <= unit_record[unit][AMV_CONTRIB_ROW_LSB+:ROW_W];
        end
      end
      if (retire_issue) begin
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          if (retire_bank_hit[bank] && retire_col[bank] < 14'd16) begin
            started[bank] <= retire_row + 1'b1;
          end
          if (retire_bank_hit[bank] && {1'b0, retire_col[bank]} + 15'd16 >= {1'b0, subpix_count}) begin
            done[bank] <= retire_row + 1'b1;
          end
        end
        if (retire_pixel == retire_last_pixel) begin
          retire_pixel <= {ROW_W{1'b0}};
          retire_bank <= 4'd0;
          retire_row <= retire_row + 1'b1;
        end else begin
          retire_pixel <= retire_pixel + 1'b1;
          retire_bank <= retire_bank + 4'd3;
        end
      end
      case (state)
        STATE_RUN: begin
          if (win_discard) begin
            state <= STATE_DRAIN;
            settle_count <= 3'd0;
          end
        end
        STATE_DRAIN: begin
          // Sweep once every unit's frame-end token is in and the last retire has left the banks
          if (retire_pixel == {ROW_W{1'b0}} && !retire_issue && tokens_ended) begin
            settle_count <= settle_count + 1'b1;
          end else begin
            settle_count <= 3'd0;
          end
          if (settle_count == 3'd7) begin
            state <= STATE_SWEEP;
            sweep_addr <= {ADDR_W{1'b0}};
          end
        end
        STATE_SWEEP: begin
          if (sweep_addr == SWEEP_LAST[ADDR_W-1:0]) begin
            state <= STATE_HALT;
            drain_count <= 3'd0;
          end
          sweep_addr <= sweep_addr + 1'b1;
        end
        default: begin
          if (drain_count != 3'd7) begin
            drain_count <= drain_count + 1'b1;
          end
          if (drain_count == 3'd5 && init_sweep) begin
            state <= STATE_RUN;
            init_sweep <= 1'b0;
          end else if (drain_count == 3'd5) begin
            sweep_done <= 1'b1;
          end
        end
      endcase
      if (win_frame_start && !init_sweep) begin
        state <= STATE_RUN;
        retire_row <= {ROW_W{1'b0}};
        retire_pixel <= {ROW_W{1'b0}};
        retire_bank <= 4'd0;
        granted_rows <= {ROW_W{1'b0}};
        for (unit = 0; unit < UNITS; unit = unit + 1) begin
          token_row[unit] <= {ROW_W{1'b0}};
        end
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          started[bank] <= {ROW_W{1'b0}};
          done[bank] <= {ROW_W{1'b0}};
        end
      end
    end
  end

  // Queue credits: taken at issue, returned when the joined pixel leaves
  reg [     3:0] join_bank;
  reg [ROW_W-1:0] join_pixel;
  reg [ROW_W-1:0] join_row;
  wire           join_ready;
  reg [BANKS-1:0] join_hit;
  reg [BANKS-1:0] join_pop;

  always @(*) begin
    join_hit = {BANKS{1'b0}};
    for (unit = 0; unit < 3; unit = unit + 1) begin
      join_hit[join_bank+unit[3:0]] = 1'b1;
    end
  end

  assign join_ready = ((queue_valid & join_hit) == join_hit) & (~win_out_valid | win_out_ready);

  always @(*) begin
    join_pop = join_ready ? join_hit : {BANKS{1'b0}};
  end

  assign queue_ready = join_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        credit[bank] <= {(QUEUE_ADDR_W + 1) {1'b0}};
      end
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        credit[bank] <= credit[bank] + {{QUEUE_ADDR_W{1'b0}}, retire_issue & retire_bank_hit[bank]} -
            {{QUEUE_ADDR_W{1'b0}}, join_pop[bank]};
      end
    end
  end

  // Join three subpixels into one pixel toward the normalizer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_out_valid <= 1'b0;
      join_bank <= 4'd0;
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
          join_bank <= 4'd0;
          join_row <= join_row + 1'b1;
          if (join_row == cfg_panel_h - 1'b1) begin
            join_frame_done <= 1'b1;
          end
        end else begin
          join_pixel <= join_pixel + 1'b1;
          join_bank <= join_bank + 4'd3;
        end
      end
      if (win_frame_start) begin
        join_bank <= 4'd0;
        join_pixel <= {ROW_W{1'b0}};
        join_row <= {ROW_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (join_ready) begin
      win_out_data <= {join_pixel == retire_last_pixel,
                       join_pixel == {ROW_W{1'b0}} && join_row == {ROW_W{1'b0}},
                       queue_data[join_bank+4'd2], queue_data[join_bank+4'd1],
                       queue_data[join_bank]};
    end
  end

  // Weight sums
  // Each sum and count lags its event by two cycles, a capture stage and an adder stage, and the
  // frame end pulses are delayed to match.
  reg  [     UNITS-1:0] taken_s1;
  reg  [     UNITS-1:0] late_s1;
  reg  [     UNITS-1:0] early_s1;
  reg  [          15:0] unit_weight_s1 [0:UNITS-1];
  reg                   retired_s1;
  reg  [          23:0] retired_weight_s1[0:2];
  reg  [          25:0] sweep_quad_s1  [0:3];
  reg  [          17:0] taken_weight_s2;
  reg  [          17:0] late_weight_s2;
  reg  [          17:0] early_weight_s2;
  reg  [           2:0] late_count_s2;
  reg  [           2:0] early_count_s2;
  reg  [          25:0] retired_weight_s2;
  reg  [          27:0] sweep_weight_s2;
  reg  [          17:0] taken_weight;
  reg  [          17:0] late_weight;
  reg  [          17:0] early_weight;
  reg  [           2:0] late_count;
  reg  [           2:0] early_count;
  reg  [          25:0] sweep_quad     [0:3];
  reg  [          27:0] sweep_weight;
  wire                  sweep_counted;
  reg                   frame_done_delay;
  reg                   discard_done_delay;
  integer               quad;

  assign sweep_counted = !init_sweep && (state == STATE_SWEEP || state == STATE_HALT);

  // Add the swept weights in groups of four
  always @(*) begin
    for (quad = 0; quad < 4; quad = quad + 1) begin
      sweep_quad[quad] = 26'd0;
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (old_valid[bank] && sweep_counted) begin
        sweep_quad[bank/4] = sweep_quad[bank/4] + {2'd0, old_weight[bank]};
      end
    end
  end

  // Capture the drops, the joined pixel and the sweep groups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_s1 <= {UNITS{1'b0}};
      late_s1 <= {UNITS{1'b0}};
      early_s1 <= {UNITS{1'b0}};
      retired_s1 <= 1'b0;
      for (quad = 0; quad < 4; quad = quad + 1) begin
        sweep_quad_s1[quad] <= 26'd0;
      end
    end else if (win_frame_start) begin
      taken_s1 <= {UNITS{1'b0}};
      late_s1 <= {UNITS{1'b0}};
      early_s1 <= {UNITS{1'b0}};
      retired_s1 <= 1'b0;
      for (quad = 0; quad < 4; quad = quad + 1) begin
        sweep_quad_s1[quad] <= 26'd0;
      end
    end else begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        taken_s1[unit] <= unit_take[unit] & ~unit_record[unit][AMV_CONTRIB_EOR_BIT];
      end
      late_s1 <= unit_late;
      early_s1 <= unit_early;
      retired_s1 <= join_ready;
      for (quad = 0; quad < 4; quad = quad + 1) begin
        sweep_quad_s1[quad] <= sweep_quad[quad];
      end
    end
  end

  always @(posedge clk) begin
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      unit_weight_s1[unit] <= unit_record[unit][AMV_CONTRIB_WEIGHT_LSB+:16];
    end
    retired_weight_s1[0] <= queue_data[join_bank][23:0];
    retired_weight_s1[1] <= queue_data[join_bank+4'd1][23:0];
    retired_weight_s1[2] <= queue_data[join_bank+4'd2][23:0];
  end

  // Add the captured weights
  always @(*) begin
    taken_weight = 18'd0;
    late_weight = 18'd0;
    early_weight = 18'd0;
    late_count = 3'd0;
    early_count = 3'd0;
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (taken_s1[unit]) begin
        taken_weight = taken_weight + {2'd0, unit_weight_s1[unit]};
      end
      if (late_s1[unit]) begin
        late_weight = late_weight + {2'd0, unit_weight_s1[unit]};
        late_count = late_count + 1'b1;
      end
      if (early_s1[unit]) begin
        early_weight = early_weight + {2'd0, unit_weight_s1[unit]};
        early_count = early_count + 1'b1;
      end
    end
    sweep_weight = {2'd0, sweep_quad_s1[0]} + {2'd0, sweep_quad_s1[1]} + {2'd0, sweep_quad_s1[2]} +
        {2'd0, sweep_quad_s1[3]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_weight_s2 <= 18'd0;
      late_weight_s2 <= 18'd0;
      early_weight_s2 <= 18'd0;
      late_count_s2 <= 3'd0;
      early_count_s2 <= 3'd0;
      retired_weight_s2 <= 26'd0;
      sweep_weight_s2 <= 28'd0;
    end else if (win_frame_start) begin
      taken_weight_s2 <= 18'd0;
      late_weight_s2 <= 18'd0;
      early_weight_s2 <= 18'd0;
      late_count_s2 <= 3'd0;
      early_count_s2 <= 3'd0;
      retired_weight_s2 <= 26'd0;
      sweep_weight_s2 <= 28'd0;
    end else begin
      taken_weight_s2 <= taken_weight;
      late_weight_s2 <= late_weight;
      early_weight_s2 <= early_weight;
      late_count_s2 <= late_count;
      early_count_s2 <= early_count;
      retired_weight_s2 <= retired_s1 ? {2'd0, retired_weight_s1[0]} + {2'd0, retired_weight_s1[1]} +
          {2'd0, retired_weight_s1[2]} : 26'd0;
      sweep_weight_s2 <= sweep_weight;
    end
  end

  // Accumulate over the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sum_in <= 48'd0;
      win_sum_retired <= 48'd0;
      win_sum_late <= 48'd0;
      win_sum_early <= 48'd0;
      win_sum_discard <= 48'd0;
      win_count_late <= 32'd0;
      win_count_early <= 32'd0;
    end else if (win_frame_start) begin
      win_sum_in <= 48'd0;
      win_sum_retired <= 48'd0;
      win_sum_late <= 48'd0;
      win_sum_early <= 48'd0;
      win_sum_discard <= 48'd0;
      win_count_late <= 32'd0;
      win_count_early <= 32'd0;
    end else begin
      win_sum_in <= win_sum_in + {30'd0, taken_weight_s2};
      win_sum_late <= win_sum_late + {30'd0, late_weight_s2};
      win_sum_early <= win_sum_early + {30'd0, early_weight_s2};
      win_sum_discard <= win_sum_discard + {20'd0, sweep_weight_s2};
      win_count_late <= win_count_late + {29'd0, late_count_s2};
      win_count_early <= win_count_early + {29'd0, early_count_s2};
      win_sum_retired <= win_sum_retired + {22'd0, retired_weight_s2};
    end
  end

  // Delay the frame end pulses past the sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_delay <= 1'b0;
      discard_done_delay <= 1'b0;
      win_frame_done <= 1'b0;
      win_discard_done <= 1'b0;
    end else begin
      frame_done_delay <= join_frame_done;
      discard_done_delay <= sweep_done;
      win_frame_done <= frame_done_delay;
      win_discard_done <= discard_done_delay;
    end
  end

endmodule
