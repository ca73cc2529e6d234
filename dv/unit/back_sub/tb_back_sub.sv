// Backward substitution unit test
module tb_back_sub;

  `include "amv_sizes.vh"

  localparam int BEATS = 14;
  localparam int MAX_WORDS = 65536;
  localparam int MAX_VERTICES = 4096;
  localparam int CYCLES_PER_COLUMN_LIMIT = 16;
  localparam int WATCHDOG_PER_COLUMN = 400;
  localparam int ABORT_CYCLES_LIMIT = 18;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic                     start = 1'b0;
  logic                     aborting = 1'b0;
  logic  [AMV_VERTEX_W-1:0] cfg_n = '0;
  logic  [  AMV_BAND_W-1:0] cfg_p = '0;
  logic                     busy;
  logic                     done;
  logic                     overflow;
  logic                     saturated;
  logic                     in_valid = 1'b0;
  logic                     in_ready;
  logic  [           255:0] in_data = '0;
  logic                     out_valid;
  logic                     out_ready = 1'b0;
  logic  [            31:0] out_data;
  logic  [AMV_VERTEX_W-1:0] out_index;

  logic  [            31:0] ly_words           [   MAX_WORDS];
  logic  [            31:0] warp_words         [MAX_VERTICES];
  int                       n;
  int                       p;
  int                       outputs_seen;
  int                       mismatches;
  int                       cycles;
  int                       problem_cycles;
  int                       watchdog;
  int                       first_output_cycle;
  int                       last_output_cycle;
  int                       done_count;
  int                       stall_left = 0;
  bit                       fill_spare;
  bit                       in_stress;
  bit                       out_stress;
  bit                       monitor_on;
  logic                     in_taken = 1'b0;
  string                    build_dir;

  always #1 clk = ~clk;

  amv_back_sub dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .aborting (aborting),
      .cfg_n    (cfg_n),
      .cfg_p    (cfg_p),
      .busy     (busy),
      .done     (done),
      .overflow (overflow),
      .saturated(saturated),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_index(out_index)
  );

  // Count cycles and stop a stuck problem
  always @(posedge clk) begin
    cycles++;
    problem_cycles++;
    if (problem_cycles > watchdog)
      $fatal(1, "watchdog: problem stuck after %0d cycles", problem_cycles);
  end

  // Check that nothing is offered in reset
  always @(posedge clk) begin
    if (!rst_n && (in_ready || out_valid)) begin
      mismatches++;
      $display("ERROR: handshake active in reset");
    end
  end

  // Drive output backpressure, with an occasional long stall that fills the output FIFO
  always @(posedge clk) begin
    if (!out_stress) begin
      out_ready  <= 1'b1;
      stall_left <= 0;
    end else if (stall_left != 0) begin
      out_ready  <= 1'b0;
      stall_left <= stall_left - 1;
    end else begin
      out_ready <= ($urandom_range(99) < 55);
      if ($urandom_range(99) < 2) stall_left <= $urandom_range(80, 20);
    end
  end

  // Compare every warp word with the model, last vertex first
  always @(posedge clk) begin
    if (rst_n && monitor_on && out_valid && out_ready) begin
      if (outputs_seen >= n) begin
        mismatches++;
        $display("ERROR: warp word %0d beyond the %0d vertices", outputs_seen, n);
      end else if (out_index !== AMV_VERTEX_W'(n - 1 - outputs_seen)
                   || out_data !== warp_words[n-1-outputs_seen]) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("MISMATCH output %0d: vertex %0d word %08h, expected vertex %0d word %08h",
                   outputs_seen, out_index, out_data, n - 1 - outputs_seen,
                   warp_words[n-1-outputs_seen]);
        end
      end
      if (outputs_seen == 0) first_output_cycle = cycles;
      last_output_cycle = cycles;
      outputs_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && done) done_count++;
  end

  // Read a hex word file with a one-line header
  task automatic read_hex(input string path, output logic [31:0] words[], input int count);
    int file;
    int code;
    string header;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    code  = $fgets(header, file);
    words = new[count];
    for (int index = 0; index < count; index++) begin
      code = $fscanf(file, "%h", word);
      if (code != 1) $fatal(1, "%s: word %0d missing", path, index);
      words[index] = word;
    end
    $fclose(file);
  endtask

  task automatic load_problem(input string name);
    logic [31:0] words[];
    read_hex($sformatf("%s/%s_ly.hex", build_dir, name), words, n * (p + 1));
    foreach (words[index]) ly_words[index] = words[index];
    read_hex($sformatf("%s/%s_warp.hex", build_dir, name), words, n);
    foreach (words[index]) warp_words[index] = words[index];
  endtask

  // Build beat b of column j: y_j, L(j+1..j+p, j), then zero words past the band, or
  // random ones where the problem asks for them to show that they are ignored
  function automatic logic [255:0] record_beat(input int column, input int beat);
    logic [255:0] data;
    for (int slot = 0; slot < 8; slot++) begin
      int position;
      position = beat * 8 + slot;
      if (position <= p) data[slot*32+:32] = ly_words[column*(p+1)+position];
      else data[slot*32+:32] = fill_spare ? $urandom : 32'h0000_0000;
    end
    return data;
  endfunction

  // Record each transfer at the clock edge so that the driver can wait race-free
  always @(posedge clk) in_taken <= in_valid && in_ready;

  // Feed records last column first; inputs change at the falling edge
  task automatic drive_records();
    for (int column = n - 1; column >= 0; column--) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (in_stress) begin
          while ($urandom_range(
              99
          ) < 25) begin
            in_valid = 1'b0;
            @(negedge clk);
          end
        end
        in_valid = 1'b1;
        in_data  = record_beat(column, beat);
        @(negedge clk);
        while (!in_taken) @(negedge clk);
      end
    end
    in_valid = 1'b0;
  endtask

  task automatic start_problem();
    @(negedge clk);
    while (busy) @(negedge clk);
    cfg_n = n[AMV_VERTEX_W-1:0];
    cfg_p = p[AMV_BAND_W-1:0];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Return at the falling edge after done, once the done counter has seen it
  task automatic wait_done();
    @(posedge clk);
    while (!done) @(posedge clk);
    @(negedge clk);
  endtask

  // Check the count, the flags and the rate of a finished problem
  task automatic finish_problem(input string name, input string mode, input int expect_overflow,
                                input int expect_saturated, input int start_cycle,
                                input int errors_before);
    real per_column;
    real steady;
    if (outputs_seen != n) begin
      mismatches++;
      $display("ERROR: %s: %0d warp words of %0d", name, outputs_seen, n);
    end
    if (overflow !== expect_overflow[0] || saturated !== expect_saturated[0]) begin
      mismatches++;
      $display("ERROR: %s: overflow %0b saturated %0b, expected %0d %0d", name, overflow,
               saturated, expect_overflow, expect_saturated);
    end
    per_column = real'(cycles - start_cycle) / n;
    steady = (n > 1) ? real'(last_output_cycle - first_output_cycle) / (n - 1) : 0.0;
    if (mode == "rate" && steady > CYCLES_PER_COLUMN_LIMIT) begin
      mismatches++;
      $display("ERROR: %s: %0.2f cycles per column, limit %0d", name, steady,
               CYCLES_PER_COLUMN_LIMIT);
    end
    $display(
        "tb_back_sub: %s n %0d p %0d %s: %0d cycles, %0.2f per column overall, %0.2f between warp words, %0d errors",
        name, n, p, mode, cycles - start_cycle, per_column, steady, mismatches - errors_before);
  endtask

  task automatic run_problem(input string name, input string mode, input int expect_overflow,
                             input int expect_saturated);
    int start_cycle;
    int errors_before;
    errors_before = mismatches;
    in_stress = (mode != "rate");
    out_stress = (mode != "rate");
    watchdog = n * WATCHDOG_PER_COLUMN + 1000;
    problem_cycles = 0;
    outputs_seen = 0;
    done_count = 0;
    monitor_on = 1'b1;
    start_problem();
    start_cycle = cycles;
    fork
      drive_records();
      wait_done();
    join
    if (done_count != 1) begin
      mismatches++;
      $display("ERROR: %s: %0d done pulses", name, done_count);
    end
    finish_problem(name, mode, expect_overflow, expect_saturated, start_cycle, errors_before);
  endtask

  // Stop the feed once a third of the warp words are out, and with hold set
  // only at a falling edge where a warp word waits for ready
  task automatic run_part_way(input bit hold);
    fork
      begin : feed
        drive_records();
      end
      begin
        while (outputs_seen < n / 3) @(posedge clk);
        @(negedge clk);
        while (hold && !(out_valid && !out_ready)) @(negedge clk);
        disable feed;
      end
    join
    in_valid = 1'b0;
  endtask

  // Reset part-way through, then start again in the first cycle after reset
  task automatic run_reset(input string name, input int expect_overflow,
                           input int expect_saturated);
    int start_cycle;
    int errors_before;
    errors_before = mismatches;
    in_stress = 1'b1;
    out_stress = 1'b1;
    watchdog = n * WATCHDOG_PER_COLUMN + 1000;
    problem_cycles = 0;
    outputs_seen = 0;
    monitor_on = 1'b1;
    start_problem();
    run_part_way(1'b0);
    $display("tb_back_sub: %s: reset after %0d warp words", name, outputs_seen);
    rst_n = 1'b0;
    in_valid = 1'b0;
    monitor_on = 1'b0;
    repeat (3) @(negedge clk);
    if (busy || out_valid || in_ready) begin
      mismatches++;
      $display("ERROR: %s: unit active in reset", name);
    end
    cfg_n = n[AMV_VERTEX_W-1:0];
    cfg_p = p[AMV_BAND_W-1:0];
    start = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (!busy) begin
      mismatches++;
      $display("ERROR: %s: start in the first cycle after reset not taken", name);
    end
    start_cycle  = cycles;
    outputs_seen = 0;
    done_count   = 0;
    monitor_on   = 1'b1;
    fork
      drive_records();
      wait_done();
    join
    finish_problem(name, "reset", expect_overflow, expect_saturated, start_cycle, errors_before);
  endtask

  // Abort part-way through with a one-cycle pulse. The unit must go idle without a
  // done pulse and then run the problem again.
  task automatic run_abort(input string name, input int expect_overflow,
                           input int expect_saturated);
    int wait_cycles;
    in_stress = 1'b1;
    out_stress = 1'b1;
    watchdog = n * WATCHDOG_PER_COLUMN + 1000;
    problem_cycles = 0;
    outputs_seen = 0;
    done_count = 0;
    monitor_on = 1'b1;
    start_problem();
    run_part_way(1'b1);
    $display("tb_back_sub: %s: abort after %0d warp words, with one waiting", name, outputs_seen);
    monitor_on = 1'b0;
    aborting   = 1'b1;
    @(negedge clk);
    aborting = 1'b0;
    wait_cycles = 1;
    while (busy) begin
      if (in_ready || out_valid) begin
        mismatches++;
        $display("ERROR: %s: handshake offered after the abort", name);
      end
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles > ABORT_CYCLES_LIMIT) begin
      mismatches++;
      $display("ERROR: %s: busy for %0d cycles after the abort, limit %0d", name, wait_cycles,
               ABORT_CYCLES_LIMIT);
    end
    repeat (2) @(negedge clk);
    if (done_count != 0) begin
      mismatches++;
      $display("ERROR: %s: done pulse after an abort", name);
    end
    $display("tb_back_sub: %s: idle %0d cycles after the abort", name, wait_cycles);
    run_problem(name, "stress", expect_overflow, expect_saturated);
  endtask

  initial begin
    int file;
    int code;
    int count;
    int expect_overflow;
    int expect_saturated;
    int spare;
    string mode;
    string name;
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "missing +build=<dir>");
    $display("tb_back_sub: build folder %s", build_dir);
    watchdog = 1000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    file  = $fopen({build_dir, "/problems.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/problems.txt", build_dir);
    count = 0;
    while (1) begin
      code = $fscanf(file, "%s %d %d %s %d %d %d", name, n, p, mode, expect_overflow,
                     expect_saturated, spare);
      if (code != 7) break;
      fill_spare = (spare != 0);
      if (n > MAX_VERTICES || n * (p + 1) > MAX_WORDS) $fatal(1, "%s: problem too large", name);
      load_problem(name);
      $display("tb_back_sub: %s loaded, n %0d p %0d, %s%s", name, n, p, mode,
               fill_spare ? ", random spare words" : "");
      case (mode)
        "reset": run_reset(name, expect_overflow, expect_saturated);
        "abort": run_abort(name, expect_overflow, expect_saturated);
        default: run_problem(name, mode, expect_overflow, expect_saturated);
      endcase
      count++;
    end
    $fclose(file);

    if (count == 0) $fatal(1, "no problems run");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("TEST PASSED");
    $finish;
  end

endmodule
