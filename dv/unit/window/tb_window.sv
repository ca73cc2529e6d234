// Window testbench
`timescale 1ns / 1ps

module tb_window;

  localparam int UNITS = 4;
  localparam int RECORDS = 4;
  localparam int RECORD_W = 70;
  localparam int TAG_BIT = 69;
  localparam int EOR_BIT = 68;
  localparam int BANKS = 32;
  localparam int PANEL_W = 64;
  localparam int PANEL_H = 40;
  localparam int COLUMNS = 3 * PANEL_W;
  localparam int MARGIN = 5;
  localparam int EARLY_GRANTS = 6;
  localparam int FRAME_END = 4095;
  localparam int TOKEN_LATENCY = 2;
  localparam int WATCHDOG_CYCLES = 3000000;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic                              m2m;
  logic                              frame_start;
  logic                              retire_grant;
  logic                              discard;
  logic                              discard_done;
  logic                              frame_done;
  logic                              frame_closed;
  logic [                      11:0] retire_row;
  logic                              out_wait;
  logic [                 UNITS-1:0] in_valid;
  logic [                 UNITS-1:0] in_ready;
  logic [         UNITS*RECORDS-1:0] in_mask;
  logic [UNITS*RECORDS*RECORD_W-1:0] in_data;
  logic                              out_valid;
  logic                              out_ready;
  logic [                     175:0] out_data;
  logic [47:0] sum_in, sum_retired, sum_late, sum_early, sum_discard;
  logic [31:0] count_late, count_early;

  // Reference: integer sums of every subpixel, written from the accumulation rules
  longint expected_weight[PANEL_H][COLUMNS];
  longint expected_value[PANEL_H][COLUMNS];
  logic [RECORD_W-1:0] queue[UNITS][$];
  bit tag[UNITS];

  int cycle;
  int mismatches;
  int pixels;
  int out_row;
  int out_pixel;
  bit exact;
  longint sent_weight;
  longint dropped_early_weight;
  longint dropped_late_weight;
  int dropped_early;
  int dropped_late;
  int seed = 1;
  int group_limit;
  int gap_odds;
  int stall_odds;
  int waits;
  longint moved[UNITS];
  int first_move[UNITS];
  int last_move[UNITS];
  int first_pixel;
  int last_pixel;
  int token_time[UNITS][int];
  int sweep_cycles;
  int written_rows;

  localparam int SLOT_ADDRESSES = 3 * 640 / BANKS;
  localparam int SWEEP_SLACK = 8;
  localparam int STATE_SWEEP = 2;

  always #0.833 clk = ~clk;

  amv_window #(
      .PANEL_W_MAX(640),
      .ADDR_W     (12)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_panel_w     (12'(PANEL_W)),
      .cfg_panel_h     (12'(PANEL_H)),
      .cfg_m2m         (m2m),
      .cfg_margin      (6'(MARGIN)),
      .win_frame_start (frame_start),
      .win_retire_grant(retire_grant),
      .win_discard     (discard),
      .win_discard_done(discard_done),
      .win_frame_done  (frame_done),
      .win_frame_closed(frame_closed),
      .win_retire_row  (retire_row),
      .win_out_wait    (out_wait),
      .win_in_valid    (in_valid),
      .win_in_ready    (in_ready),
      .win_in_mask     (in_mask),
      .win_in_data     (in_data),
      .win_out_valid   (out_valid),
      .win_out_ready   (out_ready),
      .win_out_data    (out_data),
      .win_sum_in      (sum_in),
      .win_sum_retired (sum_retired),
      .win_sum_late    (sum_late),
      .win_sum_early   (sum_early),
      .win_sum_discard (sum_discard),
      .win_count_late  (count_late),
      .win_count_early (count_early)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (discard) sweep_cycles <= 0;
    else if (dut.state == STATE_SWEEP) sweep_cycles <= sweep_cycles + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d pixels out", pixels);
  end

  // Four unit streams: groups of up to four records from each queue, a token last in its group
  always @(posedge clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (!rst_n) begin
        in_valid[unit] <= 1'b0;
      end else begin
        if (in_valid[unit] && in_ready[unit]) begin
          for (int record = 0; record < RECORDS; record++) begin
            if (in_mask[unit*RECORDS+record]) begin
              logic [RECORD_W-1:0] sent;
              sent = queue[unit].pop_front();
              if (sent[EOR_BIT]) token_time[unit][int'(sent[14+:12])] = cycle;
              moved[unit]++;
            end
          end
          if (first_move[unit] < 0) first_move[unit] = cycle;
          last_move[unit] = cycle;
        end
        if (!in_valid[unit] || in_ready[unit]) begin
          int count;
          int limit;
          count = 0;
          limit = group_limit == 0 ? $urandom_range(1, RECORDS) : group_limit;
          while (count < limit && count < queue[unit].size()) begin
            in_data[(unit*RECORDS+count)*RECORD_W+:RECORD_W] <= queue[unit][count];
            count++;
            if (queue[unit][count-1][EOR_BIT]) break;
          end
          for (int record = count; record < RECORDS; record++) begin
            in_data[(unit*RECORDS+record)*RECORD_W+:RECORD_W] <= '0;
          end
          if (count > 0 && (gap_odds == 0 || $urandom_range(0, gap_odds - 1) != 0)) begin
            in_valid[unit] <= 1'b1;
            in_mask[unit*RECORDS+:RECORDS] <= RECORDS'((1 << count) - 1);
          end else begin
            in_valid[unit] <= 1'b0;
            in_mask[unit*RECORDS+:RECORDS] <= '0;
          end
        end
      end
    end
  end

  // Cycles in which a token waits while a queue of its unit is full
  int token_full_waits;
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_token_watch
    always @(posedge clk) begin
      if (rst_n && dut.g_port[unit].u_port.token_pending &&
          (dut.g_port[unit].u_port.queue_space & {BANKS{4'b0001}}) != {BANKS{4'b0001}}) begin
        token_full_waits++;
      end
    end
  end

  // Output check against the integer sums sent
  always @(posedge clk) begin
    out_ready <= stall_odds == 0 || $urandom_range(0, stall_odds - 1) != 0;
    if (rst_n && out_wait) waits++;
    if (rst_n && out_valid && out_ready) begin
      for (int sub = 0; sub < 3; sub++) begin
        automatic longint weight = out_data[sub*58+:24];
        automatic longint value = out_data[sub*58+24+:34];
        automatic int column = 3 * out_pixel + sub;
        if (exact && (weight != expected_weight[out_row][column] || value != expected_value[out_row][column])) begin
          mismatches++;
          if (mismatches <= 10)
            $display("row %0d subpixel %0d: got %0d/%0d, expected %0d/%0d", out_row, column, weight, value,
                     expected_weight[out_row][column], expected_value[out_row][column]);
        end
      end
      if (out_data[174] != (out_row == 0 && out_pixel == 0) || out_data[175] != (out_pixel == PANEL_W - 1)) begin
        mismatches++;
        $display("flags wrong at row %0d pixel %0d", out_row, out_pixel);
      end
      if (first_pixel < 0) first_pixel = cycle;
      last_pixel = cycle;
      pixels++;
      out_pixel++;
      if (out_pixel == PANEL_W) begin
        out_pixel = 0;
        out_row++;
      end
    end
  end

  task automatic clear_expected();
    foreach (expected_weight[row, column]) begin
      expected_weight[row][column] = 0;
      expected_value[row][column] = 0;
    end
    out_row = 0;
    out_pixel = 0;
    pixels = 0;
    sent_weight = 0;
    waits = 0;
    dropped_early_weight = 0;
    dropped_late_weight = 0;
    dropped_early = 0;
    dropped_late = 0;
    foreach (token_time[unit]) token_time[unit].delete();
  endtask

  function automatic logic [RECORD_W-1:0] record_of(int unit, int row, int column, int weight, logic [25:0] value);
    return {tag[unit], 1'b0, value, 16'(weight), 12'(row), 14'(column)};
  endfunction

  // A contribution that the window must accumulate
  function automatic logic [RECORD_W-1:0] contribution(int unit, int row, int column);
    int weight = $urandom_range(1, 65535);
    int code = $urandom_range(0, 1023);
    logic [25:0] value = 26'(longint'(weight) * code % (1 << 26));
    expected_weight[row][column] += weight;
    expected_value[row][column] += value;
    sent_weight += weight;
    return record_of(unit, row, column, weight, value);
  endfunction

  // Classify by the rows already retired: late below it, early from 48 rows past it
  function automatic logic [RECORD_W-1:0] classified(int unit, int row, int column, int retired_rows);
    int weight;
    if (row >= retired_rows && row < retired_rows + 48) return contribution(unit, row, column);
    weight = $urandom_range(1, 65535);
    sent_weight += weight;
    if (row < retired_rows) begin
      dropped_late_weight += weight;
      dropped_late++;
    end else begin
      dropped_early_weight += weight;
      dropped_early++;
    end
    return record_of(unit, row, column, weight, 26'($urandom));
  endfunction

  // An end-of-row token; the frame-end token flips the unit's tag behind it
  task automatic send_token(int unit, int row);
    queue[unit].push_back({tag[unit], 1'b1, 42'd0, 12'(row), 14'd0});
    if (row == FRAME_END) tag[unit] = ~tag[unit];
  endtask

  // Columns of a few banks only, so that the units meet in the same queues
  function automatic int crowded_column();
    int column;
    do column = 32 * $urandom_range(0, COLUMNS / 32 - 1) + $urandom_range(0, 3); while (column >= COLUMNS);
    return column;
  endfunction

  // Drive the pulses from one process at the falling edge. Back-to-back pulses then never meet two
  // nonblocking writes of one signal in a time step, whose order Verilator does not keep once a task
  // has resumed from an event control.
  bit [2:0] pulse_request;

  always @(negedge clk) begin
    frame_start   <= pulse_request[0];
    retire_grant  <= pulse_request[1];
    discard       <= pulse_request[2];
    pulse_request = 3'b000;
  end

  task automatic pulse(int which);
    pulse_request[which] = 1'b1;
    @(negedge clk);
    @(posedge clk);
  endtask

  function automatic bit queues_empty();
    for (int unit = 0; unit < UNITS; unit++) if (queue[unit].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Poll the queues at every clock edge instead of waiting on the function. Verilator evaluates a
  // function call in a wait condition once, so such a wait never ends once it has blocked.
  task automatic wait_queues_empty();
    while (!queues_empty()) @(posedge clk);
  endtask

  // Each unit walks its source rows and sends a token per row; the last token ends the frame
  task automatic m2m_rows(int first, int last, int low, int high, bit crowded);
    for (int nominal = first; nominal < last; nominal++) begin
      wait (nominal + MARGIN < retire_row + 48);
      for (int unit = 0; unit < UNITS; unit++) begin
        repeat ($urandom_range(low, high)) begin
          int row = nominal + $urandom_range(0, 2 * MARGIN - 2) - MARGIN + 1;
          int column = crowded ? crowded_column() : $urandom_range(0, COLUMNS - 1);
          if (row >= 0 && row < PANEL_H) queue[unit].push_back(contribution(unit, row, column));
        end
        send_token(unit, nominal + 1 < PANEL_H ? nominal + 1 : FRAME_END);
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);
    end
  endtask

  task automatic check_sums(string where);
    longint total = sum_retired + sum_late + sum_early + sum_discard;
    $display("window: %s: in %0d retired %0d late %0d early %0d discarded %0d", where, sum_in, sum_retired,
             sum_late, sum_early, sum_discard);
    if (sum_in != total || sum_in != sent_weight) begin
      mismatches++;
      $display("window: %s: weight sums do not balance (sent %0d)", where, sent_weight);
    end
  endtask

  task automatic check_pixels(string where, int expected);
    if (pixels != expected) begin
      mismatches++;
      $display("window: %s: %0d pixels out, expected %0d", where, pixels, expected);
    end
  endtask

  task automatic start_measure();
    foreach (moved[unit]) begin
      moved[unit] = 0;
      first_move[unit] = -1;
      last_move[unit] = -1;
    end
    first_pixel = -1;
    last_pixel = -1;
  endtask

  function automatic real unit_rate(int unit);
    return real'(moved[unit]) / real'(last_move[unit] - first_move[unit] + 1);
  endfunction

  // Full memory-to-memory frame, every subpixel sum exact
  task automatic m2m_frame(string where, bit crowded, bit start);
    m2m = 1'b1;
    exact = 1'b1;
    if (start) begin
      clear_expected();
      pulse(0);
    end
    fork
      m2m_rows(0, PANEL_H, 5, 30, crowded);
      @(posedge frame_done);
    join
    check_sums(where);
    check_pixels(where, PANEL_W * PANEL_H);
    if (count_late != 0 || count_early != 0) begin
      mismatches++;
      $display("window: %s: %0d late and %0d early drops", where, count_late, count_early);
    end
  endtask

  // Expected output waits: a granted row waits from the end of the row before it until the
  // tokens that allow it have been applied
  function automatic longint expected_waits(int granted_at);
    longint total = 0;
    int row_end = granted_at;
    for (int row = 0; row < PANEL_H; row++) begin
      int allowed = 0;
      for (int unit = 0; unit < UNITS; unit++) begin
        int token = row + MARGIN + 1 < PANEL_H ? row + MARGIN + 1 : FRAME_END;
        if (token_time[unit][token] + TOKEN_LATENCY > allowed) allowed = token_time[unit][token] + TOKEN_LATENCY;
      end
      if (allowed > row_end) begin
        total += allowed - row_end;
        row_end = allowed;
      end
      row_end += PANEL_W;
    end
    return total;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    frame_start = 1'b0;
    retire_grant = 1'b0;
    discard = 1'b0;
    m2m = 1'b1;
    in_valid = '0;
    in_mask = '0;
    group_limit = 0;
    gap_odds = 4;
    stall_odds = 4;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait (dut.state == 2'd0);
    $display("window: cleared after reset at cycle %0d", cycle);

    // Units crowding a few banks, groups of one to four records, random gaps and backpressure
    token_full_waits = 0;
    m2m_frame("m2m frame, crowded banks", 1'b1, 1'b1);
    $display("window: m2m frame, crowded banks: %0d cycles of tokens behind a full queue", token_full_waits);
    if (token_full_waits == 0) begin
      mismatches++;
      $display("window: no token waited behind a full queue");
    end

    // Full groups without gaps, retire under traffic
    group_limit = 4;
    gap_odds = 0;
    stall_odds = 0;
    start_measure();
    m2m_frame("m2m frame, full groups", 1'b0, 1'b1);
    $display("window: m2m frame, full groups: %0d pixels in %0d cycles, %.2f a cycle", pixels,
             last_pixel - first_pixel + 1, real'(pixels) / real'(last_pixel - first_pixel + 1));

    // Rates: one unit alone on free banks, then all four units, then the retire
    m2m = 1'b0;
    exact = 1'b1;
    clear_expected();
    pulse(0);
    start_measure();
    for (int group = 0; group < 500; group++) begin
      automatic int row = $urandom_range(0, PANEL_H - 1);
      automatic int column = 4 * $urandom_range(0, COLUMNS / 4 - 1);
      for (int record = 0; record < RECORDS; record++) queue[0].push_back(contribution(0, row, column + record));
    end
    wait_queues_empty();
    repeat (20) @(posedge clk);
    $display("window: one unit on free banks: %0d records in %0d cycles, %.2f a cycle", moved[0],
             last_move[0] - first_move[0] + 1, unit_rate(0));
    if (unit_rate(0) < 3.9) begin
      mismatches++;
      $display("window: one unit moves fewer than 3.9 records a cycle");
    end
    start_measure();
    for (int unit = 0; unit < UNITS; unit++) begin
      repeat (2000) queue[unit].push_back(contribution(unit, $urandom_range(0, PANEL_H - 1), $urandom_range(0, COLUMNS - 1)));
    end
    wait_queues_empty();
    repeat (20) @(posedge clk);
    for (int unit = 0; unit < UNITS; unit++) begin
      $display("window: four units, random banks: unit %0d moved %0d records at %.2f a cycle", unit, moved[unit],
               unit_rate(unit));
      if (unit_rate(unit) < 3.5) begin
        mismatches++;
        $display("window: unit %0d moves fewer than 3.5 records a cycle", unit);
      end
    end

    // Retire the top half while the units fill the bottom half
    for (int unit = 0; unit < UNITS; unit++) begin
      send_token(unit, PANEL_H / 2 + MARGIN + 1);
      repeat (4000) queue[unit].push_back(contribution(unit, $urandom_range(PANEL_H / 2, PANEL_H - 1), $urandom_range(0, COLUMNS - 1)));
    end
    start_measure();
    repeat (10) @(posedge clk);
    for (int row = 0; row < PANEL_H / 2; row++) pulse(1);
    wait_queues_empty();
    wait (pixels == PANEL_W * PANEL_H / 2);
    repeat (20) @(posedge clk);
    for (int unit = 0; unit < UNITS; unit++) begin
      $display("window: four units beside the retire: unit %0d moved %0d records at %.2f a cycle", unit,
               moved[unit], unit_rate(unit));
    end
    $display("window: retire beside four units: %0d pixels in %0d cycles, %.2f a cycle", pixels,
             last_pixel - first_pixel + 1, real'(pixels) / real'(last_pixel - first_pixel + 1));
    for (int unit = 0; unit < UNITS; unit++) send_token(unit, FRAME_END);
    wait_queues_empty();
    repeat (20) @(posedge clk);
    start_measure();
    for (int row = PANEL_H / 2; row < PANEL_H; row++) pulse(1);
    @(posedge frame_done);
    check_sums("inline frame, rates");
    check_pixels("inline frame, rates", PANEL_W * PANEL_H);
    $display("window: retire alone: %0d pixels in %0d cycles, %.2f a cycle", PANEL_W * PANEL_H / 2,
             last_pixel - first_pixel + 1, real'(PANEL_W * PANEL_H / 2) / real'(last_pixel - first_pixel + 1));
    if (waits != 0) begin
      mismatches++;
      $display("window: %0d output waits with every token in ahead", waits);
    end

    // Inline grants ahead of the tokens: the output waits on the render
    exact = 1'b1;
    group_limit = 0;
    gap_odds = 4;
    clear_expected();
    pulse(0);
    begin
      int granted_at;
      longint expected;
      for (int row = 0; row < PANEL_H; row++) pulse(1);
      granted_at = cycle;
      for (int nominal = 0; nominal < PANEL_H; nominal++) begin
        wait (nominal + MARGIN < retire_row + 48);
        for (int unit = 0; unit < UNITS; unit++) begin
          repeat ($urandom_range(2, 6)) begin
            automatic int row = nominal + $urandom_range(0, 2 * MARGIN - 2) - MARGIN + 1;
            if (row >= 0 && row < PANEL_H) queue[unit].push_back(contribution(unit, row, $urandom_range(0, COLUMNS - 1)));
          end
        end
        repeat (40) @(posedge clk);
        for (int unit = 0; unit < UNITS; unit++) send_token(unit, nominal + 1 < PANEL_H ? nominal + 1 : FRAME_END);
        repeat ($urandom_range(60, 140)) @(posedge clk);
      end
      @(posedge frame_done);
      expected = expected_waits(granted_at);
      $display("window: inline frame, late tokens: %0d output waits, %0d expected", waits, expected);
      if (waits < expected - 4 * PANEL_H || waits > expected + 4 * PANEL_H || waits == 0) begin
        mismatches++;
        $display("window: output waits off the expected count");
      end
      check_sums("inline frame, late tokens");
      check_pixels("inline frame, late tokens", PANEL_W * PANEL_H);
    end

    // Late and early contributions after EARLY_GRANTS rows are retired
    stall_odds = 4;
    clear_expected();
    pulse(0);
    for (int unit = 0; unit < UNITS; unit++) send_token(unit, EARLY_GRANTS + MARGIN + 1);
    for (int row = 0; row < EARLY_GRANTS; row++) pulse(1);
    wait (pixels == EARLY_GRANTS * PANEL_W);
    repeat (20) @(posedge clk);
    if (retire_row != EARLY_GRANTS) begin
      mismatches++;
      $display("window: retire row %0d after %0d grants", retire_row, EARLY_GRANTS);
    end
    $display("window: %0d rows retired, sending early and late contributions", retire_row);
    for (int unit = 0; unit < UNITS; unit++) begin
      queue[unit].push_back(classified(unit, EARLY_GRANTS + 48, $urandom_range(0, COLUMNS - 1), EARLY_GRANTS));
      repeat (60) begin
        int pick;
        int row;
        pick = $urandom_range(0, 3);
        row = pick == 0 ? $urandom_range(0, EARLY_GRANTS - 1) :
              pick == 1 ? $urandom_range(EARLY_GRANTS, PANEL_H - 1) :
              $urandom_range(EARLY_GRANTS + 48, 4094);
        queue[unit].push_back(classified(unit, row, $urandom_range(0, COLUMNS - 1), EARLY_GRANTS));
      end
      send_token(unit, FRAME_END);
    end
    wait_queues_empty();
    repeat (30) @(posedge clk);
    $display("window: early %0d weight %0d, late %0d weight %0d, expected %0d/%0d and %0d/%0d", count_early,
             sum_early, count_late, sum_late, dropped_early, dropped_early_weight, dropped_late,
             dropped_late_weight);
    if (sum_early != dropped_early_weight || count_early != dropped_early) begin
      mismatches++;
      $display("window: early sum or count wrong");
    end
    if (sum_late != dropped_late_weight || count_late != dropped_late) begin
      mismatches++;
      $display("window: late sum or count wrong");
    end
    for (int row = EARLY_GRANTS; row < PANEL_H; row++) pulse(1);
    @(posedge frame_done);
    check_sums("inline frame, early and late drops");
    check_pixels("inline frame, early and late drops", PANEL_W * PANEL_H);

    // Source rows below the panel: their tokens retire every row, and their records to the rows
    // already retired keep coming across the last pixel, up to the frame-end tokens
    begin
      int late_at_done;
      int done_at;
      m2m = 1'b1;
      exact = 1'b1;
      group_limit = 0;
      gap_odds = 0;
      stall_odds = 4;
      clear_expected();
      pulse(0);
      for (int nominal = 0; nominal < PANEL_H + MARGIN; nominal++) begin
        wait (nominal + MARGIN < retire_row + 48);
        for (int unit = 0; unit < UNITS; unit++) begin
          repeat ($urandom_range(5, 30)) begin
            int row = nominal + $urandom_range(0, 2 * MARGIN - 2) - MARGIN + 1;
            if (row >= 0 && row < PANEL_H) queue[unit].push_back(contribution(unit, row, $urandom_range(0, COLUMNS - 1)));
          end
          send_token(unit, nominal + 1);
        end
        repeat ($urandom_range(0, 20)) @(posedge clk);
      end
      wait (retire_row >= PANEL_H - 1);
      late_at_done = -1;
      done_at = -1;
      fork
        begin
          @(posedge frame_done);
          late_at_done = count_late;
          done_at = cycle;
        end
        while (done_at < 0 || cycle < done_at + 20) begin
          for (int unit = 0; unit < UNITS; unit++) begin
            repeat (2) queue[unit].push_back(classified(unit, $urandom_range(0, PANEL_H - 2), $urandom_range(0, COLUMNS - 1), PANEL_H - 1));
          end
          @(posedge clk);
        end
      join
      for (int unit = 0; unit < UNITS; unit++) send_token(unit, FRAME_END);
      @(posedge frame_closed);
      $display("window: rows below the panel: last pixel at cycle %0d with %0d late drops, sums complete at cycle %0d with %0d",
               done_at, late_at_done, cycle, count_late);
      if (late_at_done < 0 || count_late <= late_at_done) begin
        mismatches++;
        $display("window: no late drop after the last pixel");
      end
      check_sums("rows below the panel");
      check_pixels("rows below the panel", PANEL_W * PANEL_H);
      if (sum_late != dropped_late_weight || count_late != dropped_late || count_early != 0) begin
        mismatches++;
        $display("window: rows below the panel: late %0d/%0d, expected %0d/%0d, %0d early", count_late, sum_late,
                 dropped_late, dropped_late_weight, count_early);
      end
    end

    // Early end while records are in flight, then a full frame
    begin
      longint live;
      m2m = 1'b1;
      exact = 1'b1;
      group_limit = 4;
      gap_odds = 0;
      clear_expected();
      pulse(0);
      m2m_rows(0, PANEL_H / 2, 20, 40, 1'b1);
      wait (retire_row >= 2);
      pulse(2);
      $display("window: early end at retire row %0d with %0d, %0d, %0d and %0d records queued", retire_row,
               queue[0].size(), queue[1].size(), queue[2].size(), queue[3].size());
      for (int unit = 0; unit < UNITS; unit++) begin
        repeat (30) begin
          int row = PANEL_H / 2 + $urandom_range(0, MARGIN - 1);
          queue[unit].push_back(contribution(unit, row, crowded_column()));
        end
        send_token(unit, FRAME_END);
      end
      @(posedge discard_done);
      repeat (5) @(posedge clk);
      written_rows = 0;
      for (int row = out_row; row < PANEL_H; row++) begin
        bit any;
        any = 1'b0;
        for (int column = 0; column < COLUMNS; column++) any |= expected_weight[row][column] != 0;
        written_rows += any;
      end
      $display("window: early end swept %0d cycles for %0d written rows", sweep_cycles, written_rows);
      if (sweep_cycles > written_rows * SLOT_ADDRESSES + 48 + SWEEP_SLACK) begin
        mismatches++;
        $display("window: the sweep cleared more than the written rows");
      end
      if (out_pixel != 0) begin
        mismatches++;
        $display("window: early end left row %0d unfinished at pixel %0d", out_row, out_pixel);
      end
      live = 0;
      for (int row = out_row; row < PANEL_H; row++) begin
        for (int column = 0; column < COLUMNS; column++) live += expected_weight[row][column];
      end
      check_sums("early end");
      $display("window: early end: %0d rows out, %0d weight live, %0d discarded", out_row, live, sum_discard);
      if (sum_discard != live || live == 0) begin
        mismatches++;
        $display("window: discarded weight is not what was live");
      end
    end

    // A second early end before any record needs no clear
    begin
      clear_expected();
      pulse(0);
      repeat (10) @(posedge clk);
      pulse(2);
      for (int unit = 0; unit < UNITS; unit++) send_token(unit, FRAME_END);
      @(posedge discard_done);
      repeat (5) @(posedge clk);
      $display("window: second early end swept %0d cycles", sweep_cycles);
      if (sweep_cycles > 48 + SWEEP_SLACK) begin
        mismatches++;
        $display("window: a frame without records was cleared");
      end
      check_sums("second early end");
      if (sum_discard != 0) begin
        mismatches++;
        $display("window: the second early end discarded weight");
      end
    end
    group_limit = 0;
    gap_odds = 4;
    m2m_frame("m2m frame after the early end", 1'b1, 1'b1);

    // Reset in mid-traffic, a record in the first cycle after it, then a full frame
    m2m = 1'b1;
    clear_expected();
    pulse(0);
    fork
      begin : traffic
        m2m_rows(0, PANEL_H, 5, 30, 1'b0);
      end
      begin
        repeat (3000) @(posedge clk);
        disable traffic;
      end
    join
    $display("window: reset at retire row %0d with %0d pixels out", retire_row, pixels);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (queue[unit]) queue[unit].delete();
    foreach (tag[unit]) tag[unit] = 1'b0;
    clear_expected();
    gap_odds = 0;
    queue[2].push_back(contribution(2, 0, 5));
    pulse_request[0] = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!in_valid[2]) begin
      mismatches++;
      $display("window: no record offered in the first cycle after reset");
    end
    gap_odds = 4;
    m2m_frame("m2m frame after a reset", 1'b0, 1'b0);

    $display("window: %0d mismatches", mismatches);
    if (mismatches != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
