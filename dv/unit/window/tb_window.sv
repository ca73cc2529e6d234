// Window testbench
`timescale 1ns / 1ps

module tb_window;

  localparam int UNITS = 4;
  localparam int RECORD_W = 69;
  localparam int PANEL_W = 64;
  localparam int PANEL_H = 40;
  localparam int COLUMNS = 3 * PANEL_W;
  localparam int MARGIN = 5;
  localparam int EARLY_GRANTS = 6;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      m2m;
  logic                      frame_start;
  logic                      retire_grant;
  logic                      discard;
  logic                      discard_done;
  logic                      frame_done;
  logic [              11:0] retire_row;
  logic [         UNITS-1:0] in_valid;
  logic [         UNITS-1:0] in_ready;
  logic [UNITS*RECORD_W-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [             175:0] out_data;
  logic [47:0] sum_in, sum_retired, sum_late, sum_early, sum_discard;
  logic [31:0] count_late, count_early;

  longint expected_weight[PANEL_H][COLUMNS];
  longint expected_value[PANEL_H][COLUMNS];
  logic [RECORD_W-1:0] queue[UNITS][$];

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

  always #0.833 clk = ~clk;

  amv_window #(
      .PANEL_W_MAX(640),
      .ADDR_W     (13)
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
      .win_retire_row  (retire_row),
      .win_in_valid    (in_valid),
      .win_in_ready    (in_ready),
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
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d pixels out", pixels);
  end

  // Four unit streams fed from queues, with random gaps
  always @(posedge clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (!rst_n) begin
        in_valid[unit] <= 1'b0;
      end else begin
        if (in_valid[unit] && in_ready[unit]) void'(queue[unit].pop_front());
        if ((!in_valid[unit] || in_ready[unit])) begin
          if (queue[unit].size() > 0 && $urandom_range(0, 4) != 0) begin
            in_valid[unit] <= 1'b1;
            in_data[unit*RECORD_W+:RECORD_W] <= queue[unit][0];
          end else begin
            in_valid[unit] <= 1'b0;
          end
        end
      end
    end
  end

  // Output check against the integer sums sent
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 3) != 0);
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
    sent_weight = 0;
  endtask

  function automatic logic [RECORD_W-1:0] contribution(int row, int column);
    int weight = $urandom_range(1, 65535);
    int code = $urandom_range(0, 1023);
    logic [25:0] value = 26'(longint'(weight) * code % (1 << 26));
    expected_weight[row][column] += weight;
    expected_value[row][column] += value;
    sent_weight += weight;
    return {1'b0, value, 16'(weight), 12'(row), 14'(column)};
  endfunction

  // Classify by the rows already retired: late below it, early from 48 rows past it
  function automatic logic [RECORD_W-1:0] classified(int row, int column, int retired_rows);
    int weight;
    int code;
    logic [25:0] value;
    if (row >= retired_rows && row < retired_rows + 48) return contribution(row, column);
    weight = $urandom_range(1, 65535);
    code = $urandom_range(0, 1023);
    value = 26'(longint'(weight) * code % (1 << 26));
    sent_weight += weight;
    if (row < retired_rows) begin
      dropped_late_weight += weight;
      dropped_late++;
    end else begin
      dropped_early_weight += weight;
      dropped_early++;
    end
    return {1'b0, value, 16'(weight), 12'(row), 14'(column)};
  endfunction

  // Token that ends a unit's frame
  function automatic logic [68:0] end_token();
    return {1'b1, 42'd0, 12'd4095, 14'd0};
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

  // One m2m frame: each unit walks its source rows and sends a token per row
  task automatic m2m_frame(int rows_to_send);
    clear_expected();
    pulse(0);
    for (int nominal = 0; nominal < rows_to_send; nominal++) begin
      wait (nominal + MARGIN < retire_row + 48);
      for (int unit = 0; unit < UNITS; unit++) begin
        repeat ($urandom_range(5, 30)) begin
          int row = nominal + $urandom_range(0, 2 * MARGIN - 2) - MARGIN + 1;
          if (row >= 0 && row < PANEL_H) queue[unit].push_back(contribution(row, $urandom_range(0, COLUMNS - 1)));
        end
        queue[unit].push_back({1'b1, 42'd0, 12'(nominal + 1 < PANEL_H ? nominal + 1 : 4095), 14'd0});
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);
    end
  endtask

  task automatic check_sums(string where, bit with_discard);
    longint total = sum_retired + sum_late + sum_early + (with_discard ? sum_discard : 0);
    $display("window: %s: in %0d retired %0d late %0d early %0d discarded %0d", where, sum_in, sum_retired,
             sum_late, sum_early, sum_discard);
    if (sum_in != total || sum_in != sent_weight) begin
      mismatches++;
      $display("window: %s: weight sums do not balance (sent %0d)", where, sent_weight);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    frame_start = 1'b0;
    retire_grant = 1'b0;
    discard = 1'b0;
    m2m = 1'b1;
    in_valid = '0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait (dut.state == 2'd0);
    $display("window: cleared after reset at cycle %0d", cycle);

    // Full m2m frames, every subpixel sum exact
    exact = 1'b1;
    for (int frame = 0; frame < 2; frame++) begin
      fork
        m2m_frame(PANEL_H);
        @(posedge frame_done);
      join
      check_sums($sformatf("m2m frame %0d", frame), 1'b0);
      repeat (10) @(posedge clk);
      if (pixels != (frame + 1) * PANEL_W * PANEL_H) begin
        mismatches++;
        $display("window: %0d pixels out", pixels);
      end
    end

    // Early frame end: discard what is live
    exact = 1'b0;
    m2m_frame(PANEL_H / 2);
    wait (queue[0].size() == 0 && queue[1].size() == 0 && queue[2].size() == 0 && queue[3].size() == 0);
    repeat (20) @(posedge clk);
    pulse(2);
    repeat (20) @(posedge clk);
    $display("window: discard asked at cycle %0d, sending the frame-end tokens", cycle);
    for (int unit = 0; unit < UNITS; unit++) queue[unit].push_back(end_token());
    @(posedge discard_done);
    check_sums("discarded frame", 1'b1);
    repeat (5) @(posedge clk);
    if (sum_discard == 0) begin
      mismatches++;
      $display("window: nothing discarded");
    end

    // Inline retire by grants, with late contributions
    m2m = 1'b0;
    exact = 1'b1;
    pixels = 0;
    clear_expected();
    pulse(0);
    for (int row = 0; row < PANEL_H; row++) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        repeat (10) queue[unit].push_back(contribution(row, $urandom_range(0, COLUMNS - 1)));
      end
    end
    for (int unit = 0; unit < UNITS; unit++) queue[unit].push_back(end_token());
    wait (queue[0].size() == 0 && queue[1].size() == 0 && queue[2].size() == 0 && queue[3].size() == 0);
    repeat (20) @(posedge clk);
    for (int row = 0; row < PANEL_H; row++) begin
      pulse(1);
      if (row == PANEL_H / 2) begin
        exact = 1'b0;
        repeat (40) queue[0].push_back(contribution($urandom_range(0, 2), $urandom_range(0, COLUMNS - 1)));
      end
    end
    @(posedge frame_done);
    check_sums("inline frame with late contributions", 1'b0);
    repeat (10) @(posedge clk);
    if (count_late == 0) begin
      mismatches++;
      $display("window: no late contribution counted");
    end

    // Inline frame with early and late contributions after EARLY_GRANTS rows are retired
    exact = 1'b1;
    pixels = 0;
    clear_expected();
    dropped_early_weight = 0;
    dropped_late_weight = 0;
    dropped_early = 0;
    dropped_late = 0;
    pulse(0);
    for (int unit = 0; unit < UNITS; unit++) queue[unit].push_back(end_token());
    for (int row = 0; row < EARLY_GRANTS; row++) pulse(1);
    wait (pixels == EARLY_GRANTS * PANEL_W);
    repeat (20) @(posedge clk);
    if (retire_row != EARLY_GRANTS) begin
      mismatches++;
      $display("window: retire row %0d after %0d grants", retire_row, EARLY_GRANTS);
    end
    $display("window: %0d rows retired, sending early and late contributions", retire_row);
    for (int unit = 0; unit < UNITS; unit++) begin
      queue[unit].push_back(classified(EARLY_GRANTS + 48, $urandom_range(0, COLUMNS - 1), EARLY_GRANTS));
      repeat (30) begin
        int pick;
        int row;
        pick = $urandom_range(0, 3);
        row = pick == 0 ? $urandom_range(0, EARLY_GRANTS - 1) :
              pick == 1 ? $urandom_range(EARLY_GRANTS, PANEL_H - 1) :
              $urandom_range(EARLY_GRANTS + 48, 4095);
        queue[unit].push_back(classified(row, $urandom_range(0, COLUMNS - 1), EARLY_GRANTS));
      end
    end
    wait (queue[0].size() == 0 && queue[1].size() == 0 && queue[2].size() == 0 && queue[3].size() == 0);
    repeat (20) @(posedge clk);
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
    check_sums("inline frame with early contributions", 1'b0);
    repeat (10) @(posedge clk);
    if (pixels != PANEL_W * PANEL_H) begin
      mismatches++;
      $display("window: %0d pixels out", pixels);
    end

    $display("window: %0d pixels checked, %0d mismatches", pixels, mismatches);
    if (mismatches != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
