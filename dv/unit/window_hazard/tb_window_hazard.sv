// Window hazard testbench
`timescale 1ns / 1ps

module tb_window_hazard;

  localparam int UNITS = 4;
  localparam int RECORDS = 4;
  localparam int RECORD_W = 70;
  localparam int GROUP_W = RECORDS * RECORD_W;
  localparam int EOR_BIT = 68;
  localparam int BANKS = 32;
  localparam int ROWS = 48;
  localparam int PANEL_W_MAX = 640;
  localparam int PANEL_W = 32;
  localparam int COLUMNS = 3 * PANEL_W;
  localparam int HEIGHT_MAX = 49;
  localparam int FRAME_END = 4095;
  localparam int CLEAR_CYCLES = ROWS * 3 * PANEL_W_MAX / BANKS;
  localparam int SIDE = 20;
  localparam int OFFSET_FIRST = -40;
  localparam int OFFSET_LAST = 200;
  localparam int FRAME_LIMIT = 20000 + 2 * CLEAR_CYCLES;
  localparam int WATCHDOG_CYCLES = 3000000;

  localparam int OUTCOME_FIRST = 0;
  localparam int OUTCOME_SECOND = 1;
  localparam int OUTCOME_BAD = 2;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic [              11:0] panel_h;
  logic                      frame_start;
  logic                      retire_grant;
  logic                      discard;
  logic                      discard_done;
  logic                      frame_done;
  logic [              11:0] retire_row;
  logic                      out_wait;
  logic [         UNITS-1:0] in_valid;
  logic [         UNITS-1:0] in_ready;
  logic [ UNITS*RECORDS-1:0] in_mask;
  logic [   UNITS*GROUP_W-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [             175:0] out_data;
  logic [47:0] sum_in, sum_retired, sum_late, sum_early, sum_discard;
  logic [31:0] count_late, count_early;

  always #0.833 clk = ~clk;

  amv_window #(
      .PANEL_W_MAX(PANEL_W_MAX),
      .ADDR_W     (12)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_panel_w     (12'(PANEL_W)),
      .cfg_panel_h     (panel_h),
      .cfg_m2m         (1'b0),
      .cfg_margin      (6'd0),
      .win_frame_start (frame_start),
      .win_retire_grant(retire_grant),
      .win_discard     (discard),
      .win_discard_done(discard_done),
      .win_frame_done  (frame_done),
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

  // Scheduled stimulus: every group and pulse has the clock edge at which it must be taken
  typedef struct {
    int                 due;
    int                 count;
    logic [GROUP_W-1:0] data;
  } group_t;

  group_t plan[UNITS][$];
  int pulse_plan[3][$];
  int taken_at[UNITS][$];
  bit tag[UNITS];

  // Reference sums of the running frame, written from the accumulation rules
  longint expected_weight[HEIGHT_MAX][COLUMNS];
  longint expected_value[HEIGHT_MAX][COLUMNS];
  longint observed_weight[HEIGHT_MAX][COLUMNS];
  longint observed_value[HEIGHT_MAX][COLUMNS];
  longint sent_weight;
  longint expected_late;
  longint expected_early;

  int now;
  int errors;
  int cases;
  int late_takes;
  bit strict;
  int out_row;
  int out_pixel;
  int pixels;
  int frame_done_count;
  int discard_done_count;
  longint final_sum[5];
  string label;

  // Drive groups and pulses at the falling edge for the next rising edge
  always @(negedge clk) begin
    bit [2:0] pulses;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (rst_n && plan[unit].size() != 0 && plan[unit][0].due <= now + 1) begin
        in_valid[unit] = 1'b1;
        in_mask[unit*RECORDS+:RECORDS] = RECORDS'((1 << plan[unit][0].count) - 1);
        in_data[unit*GROUP_W+:GROUP_W] = plan[unit][0].data;
      end else begin
        in_valid[unit] = 1'b0;
        in_mask[unit*RECORDS+:RECORDS] = '0;
        in_data[unit*GROUP_W+:GROUP_W] = '0;
      end
    end
    for (int which = 0; which < 3; which++) begin
      pulses[which] = rst_n && pulse_plan[which].size() != 0 && pulse_plan[which][0] <= now + 1;
      if (pulses[which]) void'(pulse_plan[which].pop_front());
    end
    frame_start  = pulses[0];
    retire_grant = pulses[1];
    discard      = pulses[2];
  end

  // Count edges, log taken groups, collect retired pixels and the sums at each done pulse
  always @(posedge clk) begin
    now++;
    if (now > WATCHDOG_CYCLES) $fatal(1, "window_hazard: watchdog at cycle %0d in %s, TEST FAILED", now, label);
    if (rst_n) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (in_valid[unit] && in_ready[unit] && plan[unit].size() != 0) begin
          if (plan[unit][0].due != now) late_takes++;
          taken_at[unit].push_back(now);
          void'(plan[unit].pop_front());
        end
      end
      if (out_valid && out_ready) begin
        if (out_row >= HEIGHT_MAX) begin
          errors++;
          $display("window_hazard: %s: pixel beyond the last row", label);
        end else begin
          for (int sub = 0; sub < 3; sub++) begin
            observed_weight[out_row][3*out_pixel+sub] = out_data[sub*58+:24];
            observed_value[out_row][3*out_pixel+sub]  = out_data[sub*58+24+:34];
          end
        end
        if (out_data[174] != (out_row == 0 && out_pixel == 0) || out_data[175] != (out_pixel == PANEL_W - 1)) begin
          errors++;
          $display("window_hazard: %s: flags wrong at row %0d pixel %0d", label, out_row, out_pixel);
        end
        pixels++;
        out_pixel++;
        if (out_pixel == PANEL_W) begin
          out_pixel = 0;
          out_row++;
        end
      end
      if (frame_done || discard_done) begin
        final_sum[0] = sum_in;
        final_sum[1] = sum_retired;
        final_sum[2] = sum_late;
        final_sum[3] = sum_early;
        final_sum[4] = sum_discard;
      end
      if (frame_done) frame_done_count++;
      if (discard_done) discard_done_count++;
    end
  end

  assign out_ready = 1'b1;

  function automatic logic [RECORD_W-1:0] record_of(int unit, int row, int column, int weight, logic [25:0] value);
    return {tag[unit], 1'b0, value, 16'(weight), 12'(row), 14'(column)};
  endfunction

  // Queue one group of records, a token last if asked
  task automatic send(int unit, int due, logic [RECORD_W-1:0] records[$], int token_row = -1);
    group_t group;
    group.due = due;
    group.count = records.size();
    group.data = '0;
    foreach (records[index]) group.data[index*RECORD_W+:RECORD_W] = records[index];
    if (token_row >= 0) begin
      group.data[group.count*RECORD_W+:RECORD_W] = {tag[unit], 1'b1, 42'd0, 12'(token_row), 14'd0};
      group.count++;
      if (token_row == FRAME_END) tag[unit] = ~tag[unit];
    end
    plan[unit].push_back(group);
  endtask

  function automatic logic [25:0] value_of(int weight, int code);
    return 26'(longint'(weight) * code);
  endfunction

  // A record that the window must accumulate
  function automatic logic [RECORD_W-1:0] live(int unit, int row, int column, int weight = 0, int code = -1);
    logic [25:0] value;
    if (weight == 0) weight = $urandom_range(1, 65535);
    if (code < 0) code = $urandom_range(0, 1023);
    value = value_of(weight, code);
    expected_weight[row][column] += weight;
    expected_value[row][column] += value;
    sent_weight += weight;
    return record_of(unit, row, column, weight, value);
  endfunction

  task automatic tokens(int due, int row);
    logic [RECORD_W-1:0] none[$];
    for (int unit = 0; unit < UNITS; unit++) send(unit, due, none, row);
  endtask

  task automatic grants(int due, int count);
    for (int row = 0; row < count; row++) pulse_plan[1].push_back(due + row);
  endtask

  task automatic wait_until(int edge_number);
    while (now < edge_number) @(negedge clk);
  endtask

  task automatic wait_count(ref int counter, input int target, input string what);
    int limit = now + FRAME_LIMIT;
    while (counter < target && now < limit) @(negedge clk);
    if (counter < target) $fatal(1, "window_hazard: %s: no %s within %0d cycles, TEST FAILED", label, what, FRAME_LIMIT);
  endtask

  task automatic clear_reference();
    foreach (expected_weight[row, column]) begin
      expected_weight[row][column] = 0;
      expected_value[row][column]  = 0;
      observed_weight[row][column] = -1;
      observed_value[row][column]  = -1;
    end
    sent_weight = 0;
    expected_late = 0;
    expected_early = 0;
    out_row = 0;
    out_pixel = 0;
    pixels = 0;
    late_takes = 0;
    foreach (taken_at[unit]) taken_at[unit].delete();
  endtask

  // Start a frame of the given height two edges ahead
  task automatic start_frame(int height, string name, bit idle = 1'b1);
    label = name;
    strict = idle;
    panel_h = 12'(height);
    clear_reference();
    pulse_plan[0].push_back(now + 2);
    wait_until(now + 4);
  endtask

  // Compare the retired rows and the weight sums with the reference
  task automatic check(int rows_out, bit ended_early);
    int wrong = 0;
    longint retired = 0;
    longint live_weight = 0;
    for (int row = 0; row < HEIGHT_MAX; row++) begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (row < rows_out) begin
          retired += expected_weight[row][column];
          if (observed_weight[row][column] != expected_weight[row][column] ||
              observed_value[row][column] != expected_value[row][column]) begin
            wrong++;
            if (wrong <= 4)
              $display("window_hazard: %s: row %0d subpixel %0d retired %0d/%0d, expected %0d/%0d", label, row, column,
                       observed_weight[row][column], observed_value[row][column], expected_weight[row][column],
                       expected_value[row][column]);
          end
        end else begin
          live_weight += expected_weight[row][column];
        end
      end
    end
    if (pixels != rows_out * PANEL_W) begin
      wrong++;
      $display("window_hazard: %s: %0d pixels retired, expected %0d", label, pixels, rows_out * PANEL_W);
    end
    if (final_sum[0] != final_sum[1] + final_sum[2] + final_sum[3] + final_sum[4] || final_sum[0] != sent_weight ||
        final_sum[1] != retired || final_sum[2] != expected_late || final_sum[3] != expected_early ||
        final_sum[4] != (ended_early ? live_weight : 0)) begin
      wrong++;
      $display("window_hazard: %s: in %0d retired %0d late %0d early %0d discarded %0d", label, final_sum[0],
               final_sum[1], final_sum[2], final_sum[3], final_sum[4]);
      $display("window_hazard: %s: expected %0d, %0d, %0d, %0d and %0d", label, sent_weight, retired, expected_late,
               expected_early, ended_early ? live_weight : 0);
    end
    if (strict && late_takes != 0) begin
      wrong++;
      $display("window_hazard: %s: %0d groups taken after their cycle, so the window was not idle", label, late_takes);
    end
    errors += wrong != 0;
    cases++;
  endtask

  // End the frame with every unit's frame-end token and retire the rows not yet granted
  task automatic finish_frame(int due, int granted);
    tokens(due, FRAME_END);
    grants(due + 10, int'(panel_h) - granted);
    wait_count(frame_done_count, frame_done_count + 1, "frame done");
    repeat (2) @(negedge clk);
    check(int'(panel_h), 1'b0);
  endtask

  // Two records into one word, d edges apart (d = 0: both in one group)
  task automatic record_record(int distance);
    logic [RECORD_W-1:0] records[$];
    int base;
    int row = 1;
    int column = 40;
    start_frame(2, $sformatf("record then record, %0d apart", distance));
    base = now + 10;
    records.push_back(live(0, row, column));
    if (distance == 0) records.push_back(live(0, row, column));
    send(0, base, records);
    if (distance != 0) begin
      records.delete();
      records.push_back(live(0, row, column));
      send(0, base + distance, records);
    end
    finish_frame(base + distance + 40, 0);
    if (taken_at[0].size() < 2 || (distance != 0 && taken_at[0][1] - taken_at[0][0] != distance)) begin
      errors++;
      $display("window_hazard: %s: groups not taken %0d apart", label, distance);
    end
  endtask

  // Four records into one word in one group, then in four groups on consecutive edges
  task automatic record_chain(bit one_group);
    logic [RECORD_W-1:0] records[$];
    int base;
    start_frame(2, one_group ? "four records into one word in one group" : "four records into one word, one an edge");
    base = now + 10;
    for (int index = 0; index < 4; index++) begin
      records.push_back(live(0, 0, 50));
      if (!one_group) begin
        send(0, base + index, records);
        records.delete();
      end
    end
    if (one_group) send(0, base, records);
    finish_frame(base + 40, 0);
  endtask

  // A record into a word of row 0 at an offset from the grant that retires row 0. The record lands
  // ahead of the retire (first outcome) or is dropped as late (second outcome), never anything else.
  task automatic record_retire(int column, int offset, output int outcome);
    logic [RECORD_W-1:0] records[$];
    int grant_at;
    int weight;
    int code;
    start_frame(2, $sformatf("record then retire, subpixel %0d, record %0d from the grant", column, offset));
    tokens(now + 2, 1);
    grant_at = now + 120;
    records.push_back(live(0, 0, column));
    send(0, grant_at - 100, records);
    records.delete();
    weight = $urandom_range(1, 65535);
    code = $urandom_range(0, 1023);
    records.push_back(live(0, 0, column, weight, code));
    send(0, grant_at + offset, records);
    grants(grant_at, 1);
    tokens(grant_at + (offset > 0 ? offset : 0) + 60, FRAME_END);
    grants(grant_at + (offset > 0 ? offset : 0) + 70, 1);
    wait_count(frame_done_count, frame_done_count + 1, "frame done");
    repeat (2) @(negedge clk);
    outcome = OUTCOME_FIRST;
    if (final_sum[2] == weight) begin
      outcome = OUTCOME_SECOND;
      expected_weight[0][column] -= weight;
      expected_value[0][column] -= value_of(weight, code);
      expected_late = weight;
    end
    begin
      int errors_before = errors;
      check(2, 1'b0);
      if (errors != errors_before) outcome = OUTCOME_BAD;
    end
  endtask

  // The retire of row 0 clears a word, and a record of row 48, the next occupant of that word, follows
  // at an offset. It is dropped as early (first outcome) or accumulated onto a cleared word (second).
  // A frame whose record was dropped ends early once row 0 has left, because nothing is left to read.
  task automatic retire_record(int column, int offset, output int outcome);
    logic [RECORD_W-1:0] records[$];
    int grant_at;
    int settled;
    int weight;
    int code;
    int errors_before;
    start_frame(HEIGHT_MAX, $sformatf("retire then next occupant, subpixel %0d, record %0d from the grant", column, offset));
    tokens(now + 2, 1);
    grant_at = now + 120;
    records.push_back(live(0, 0, column));
    send(0, grant_at - 100, records);
    records.delete();
    weight = $urandom_range(1, 65535);
    code = $urandom_range(0, 1023);
    records.push_back(live(0, ROWS, column, weight, code));
    send(0, grant_at + offset, records);
    grants(grant_at, 1);
    settled = grant_at + (offset > 0 ? offset : 0) + 60;
    wait_until(settled);
    errors_before = errors;
    if (sum_early == weight && pixels == PANEL_W) begin
      outcome = OUTCOME_FIRST;
      expected_weight[ROWS][column] -= weight;
      expected_value[ROWS][column] -= value_of(weight, code);
      expected_early = weight;
      tokens(now + 2, FRAME_END);
      pulse_plan[2].push_back(now + 2);
      wait_count(discard_done_count, discard_done_count + 1, "discard done");
      repeat (2) @(negedge clk);
      check(1, 1'b1);
    end else begin
      outcome = OUTCOME_SECOND;
      tokens(now + 2, FRAME_END);
      grants(now + 10, HEIGHT_MAX - 1);
      wait_count(frame_done_count, frame_done_count + 1, "frame done");
      repeat (2) @(negedge clk);
      check(HEIGHT_MAX, 1'b0);
    end
    if (errors != errors_before) outcome = OUTCOME_BAD;
  endtask

  // Step the offset until the order of the two operations has flipped and SIDE cases lie on each
  // side. The outcome may change once only.
  task automatic sweep(bit next_occupant, int column);
    int outcome;
    int first = 0;
    int second = 0;
    int bad = 0;
    int change = OFFSET_LAST + 1;
    string name = next_occupant ? "retire then next occupant" : "record then retire";
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST && second + bad < SIDE; offset++) begin
      if (next_occupant) retire_record(column, offset, outcome);
      else record_retire(column, offset, outcome);
      if (outcome == OUTCOME_FIRST) begin
        first++;
        if (second + bad != 0) begin
          errors++;
          $display("window_hazard: %s: the order flipped back at offset %0d", label, offset);
        end
      end else begin
        if (change > OFFSET_LAST) change = offset;
        if (outcome == OUTCOME_SECOND) second++;
        else bad++;
      end
    end
    $display("window_hazard: %s, subpixel %0d: %0d cases %s, then %0d %s from offset %0d, %0d wrong, at cycle %0d", name,
             column, first, next_occupant ? "early" : "ahead of the retire", second,
             next_occupant ? "accumulated" : "late", change, bad, now);
    if (first < SIDE || second + bad < SIDE) begin
      errors++;
      $display("window_hazard: %s: fewer than %0d cases on a side of the order change", name, SIDE);
    end
  endtask

  // An early end with records on consecutive edges right up to the frame-end tokens. Each edge's
  // records are the first of their row, so only a written flag set at issue marks the row.
  task automatic early_end(int edges, bit four_units, bit token_apart, int discard_lead, int retired_rows);
    logic [RECORD_W-1:0] records[$];
    int base;
    int last_row;
    start_frame(HEIGHT_MAX, $sformatf("early end, %0d edges of %s, token %s, discard %0d ahead, %0d rows retired", edges,
                                      four_units ? "four units" : "one record", token_apart ? "apart" : "in the last group",
                                      discard_lead, retired_rows));
    base = now + 10;
    if (retired_rows != 0) begin
      tokens(base, retired_rows);
      for (int row = 0; row < retired_rows; row++) begin
        records.delete();
        records.push_back(live(1, row, 3 * row + 5));
        send(1, base + 1 + row, records);
      end
      grants(base + 30, retired_rows);
      wait_until(base + 30);
      while (pixels < retired_rows * PANEL_W) @(negedge clk);
      base = now + 10;
    end

    for (int edge_index = 0; edge_index < edges; edge_index++) begin
      int row = retired_rows + edges - 1 - edge_index;
      bit last = edge_index == edges - 1;
      for (int unit = 0; unit < (four_units ? UNITS : 1); unit++) begin
        int count = four_units ? (last && !token_apart ? 3 : 4) : 1;
        records.delete();
        for (int index = 0; index < count; index++) begin
          records.push_back(live(unit, row, four_units ? 8 * unit + 2 * index + 32 * (edge_index % 3) : 7));
        end
        send(unit, base + edge_index, records, last && !token_apart ? FRAME_END : -1);
      end
    end
    records.delete();
    for (int unit = 0; unit < UNITS; unit++) begin
      if (token_apart || (!four_units && unit != 0)) send(unit, base + edges - 1 + token_apart, records, FRAME_END);
    end
    pulse_plan[2].push_back(base + edges - 1 - discard_lead);
    wait_count(discard_done_count, discard_done_count + 1, "discard done");
    repeat (2) @(negedge clk);
    check(retired_rows, 1'b1);

    // The next frame reads every slot that the ended frame wrote
    start_frame(retired_rows + edges + 2, $sformatf("frame after early end of %0d edges", edges));
    base = now + 10;
    records.delete();
    records.push_back(live(2, 0, 11));
    records.push_back(live(2, retired_rows + edges - 1, 7));
    send(2, base, records);
    finish_frame(base + 20, 0);
  endtask

  // Records from every unit on consecutive edges into random rows and columns
  task automatic traffic(int first, int edges, int low_row, int high_row);
    logic [RECORD_W-1:0] records[$];
    for (int edge_index = 0; edge_index < edges; edge_index++) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        records.delete();
        repeat ($urandom_range(1, RECORDS)) begin
          records.push_back(live(unit, $urandom_range(low_row, high_row), $urandom_range(0, COLUMNS - 1)));
        end
        send(unit, first + edge_index, records);
      end
    end
  endtask

  // Reset the window at an edge, dropping every scheduled group and pulse
  task automatic reset_window(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    foreach (plan[unit]) plan[unit].delete();
    foreach (pulse_plan[which]) pulse_plan[which].delete();
    foreach (tag[unit]) tag[unit] = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // A full frame into the rows that the interrupted frame left live, the first record and the start
  // in the first edge after the reset when asked
  task automatic frame_after_reset(string name, bit first_edge);
    int base;
    if (first_edge) begin
      logic [RECORD_W-1:0] records[$];
      label = name;
      strict = 1'b0;
      panel_h = 12'(HEIGHT_MAX);
      clear_reference();
      pulse_plan[0].push_back(now + 1);
      records.push_back(live(2, 3, 17));
      send(2, now + 1, records);
      @(negedge clk);
      @(negedge clk);
      if (!in_valid[2] && taken_at[2].size() == 0) begin
        errors++;
        $display("window_hazard: %s: no group offered in the first edge after the reset", label);
      end
      late_takes = 0;
      base = now + 10;
    end else begin
      repeat (2 * CLEAR_CYCLES) @(negedge clk);
      start_frame(HEIGHT_MAX, name, 1'b0);
      base = now + 10;
    end
    traffic(base, 40, 0, ROWS - 1);
    wait_until(base + 40);
    wait (plan[0].size() + plan[1].size() + plan[2].size() + plan[3].size() == 0);
    late_takes = 0;
    finish_frame(now + 5, 0);
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    panel_h = 12'(HEIGHT_MAX);
    in_valid = '0;
    in_mask = '0;
    in_data = '0;
    frame_start = 1'b0;
    retire_grant = 1'b0;
    discard = 1'b0;
    label = "reset";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2 * CLEAR_CYCLES) @(negedge clk);

    // First frame from the random power-up state
    start_frame(HEIGHT_MAX, "first frame after power-up", 1'b0);
    traffic(now + 10, 40, 0, ROWS - 1);
    finish_frame(now + 60, 0);
    $display("window_hazard: first frame after power-up: %0d errors at cycle %0d", errors, now);

    // Two records into one word at every distance
    for (int distance = 0; distance <= 20; distance++) record_record(distance);
    record_chain(1'b1);
    record_chain(1'b0);
    $display("window_hazard: record then record at distances 0 to 20 and two chains: %0d errors at cycle %0d", errors, now);

    // A record and the retire of its word in either order, first and last subpixel of a bank's row
    sweep(1'b0, 1);
    sweep(1'b0, 3 * PANEL_W - 1);

    // The retire of a word and the record of its next occupant. The word is the last of its bank's
    // row, because the next occupant is taken only once the whole row has passed the bank.
    sweep(1'b1, 3 * PANEL_W - 1);
    $display("window_hazard: record and retire sweeps done: %0d errors at cycle %0d", errors, now);

    // Early ends with records in every stage
    for (int edges = 1; edges <= 16; edges++) begin
      early_end(edges, 1'b0, edges % 2, 0, 0);
      early_end(edges, 1'b1, 1'b0, 0, 0);
    end
    for (int edges = 1; edges <= 16; edges += 3) begin
      early_end(edges, 1'b0, 1'b0, edges + 3, 0);
      early_end(edges, 1'b1, 1'b1, -2, 0);
      early_end(edges, 1'b0, 1'b1, 0, 2);
      early_end(edges, 1'b1, 1'b0, edges + 3, 2);
    end
    $display("window_hazard: early ends done: %0d errors at cycle %0d", errors, now);

    // Reset in mid-traffic with live rows, the next frame started in the first edge after it
    start_frame(HEIGHT_MAX, "interrupted by reset in mid-traffic", 1'b0);
    tokens(now + 2, 4);
    traffic(now + 10, 200, 0, 30);
    grants(now + 60, 3);
    wait_until(now + 150);
    $display("window_hazard: reset in mid-traffic at retire row %0d with %0d pixels out", retire_row, pixels);
    reset_window(3);
    frame_after_reset("frame after a reset in mid-traffic", 1'b1);

    // Reset during a row retire with every slot live
    start_frame(HEIGHT_MAX, "interrupted by reset during a retire", 1'b0);
    traffic(now + 10, 60, 0, ROWS - 1);
    tokens(now + 80, FRAME_END);
    grants(now + 90, HEIGHT_MAX);
    while (pixels < 10 * PANEL_W + 7) @(negedge clk);
    $display("window_hazard: reset during the retire of row %0d", out_row);
    reset_window(3);
    frame_after_reset("frame after a reset during a retire", 1'b0);

    // Reset during the clear of an early end
    start_frame(HEIGHT_MAX, "interrupted by reset during an early-end clear", 1'b0);
    traffic(now + 10, 60, 0, ROWS - 1);
    tokens(now + 80, FRAME_END);
    begin
      int clears;
      clears = discard_done_count;
      pulse_plan[2].push_back(now + 85);
      wait_until(now + 85 + 200);
      $display("window_hazard: reset 200 cycles after the early end");
      if (discard_done_count != clears) begin
        errors++;
        $display("window_hazard: the clear finished before the reset");
      end
    end
    reset_window(3);
    frame_after_reset("frame after a reset during an early-end clear", 1'b1);

    $display("window_hazard: %0d cases, %0d with errors, %0d cycles", cases, errors, now);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
