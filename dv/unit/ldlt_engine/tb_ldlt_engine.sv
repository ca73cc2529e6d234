// LDLT engine unit test
module tb_ldlt_engine;

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  localparam int LANES = 112;
  localparam int RECORD_WORDS = 112;
  localparam int BEATS = 14;
  localparam int CYCLES_PER_COLUMN_LIMIT = 400;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic                       start = 1'b0;
  logic [   AMV_VERTEX_W-1:0] cfg_n = '0;
  logic [     AMV_BAND_W-1:0] cfg_p = '0;
  logic                       busy;
  logic                       done;
  logic                       fail_pivot;
  logic                       fail_overflow;
  logic [   AMV_VERTEX_W-1:0] fail_column;
  logic [               31:0] stall_count;
  logic                       in_valid = 1'b0;
  logic                       in_ready;
  logic [  AMV_ASM_COL_W-1:0] in_data = '0;
  logic                       out_valid;
  logic                       out_ready = 1'b0;
  logic [              255:0] out_data;
  logic                       out_last;

  logic [AMV_ASM_COL_W-1:0] vertices[$];
  logic [255:0]             beats[$];
  int                       beats_seen;
  int                       mismatches;
  int                       cycles;
  int                       problem_cycles;
  int                       watchdog;
  bit                       stress;
  bit                       monitor_on;
  logic                     in_taken = 1'b0;
  string                    build_dir;

  always #1 clk = ~clk;

  amv_ldlt_engine #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .cfg_n        (cfg_n),
      .cfg_p        (cfg_p),
      .busy         (busy),
      .done         (done),
      .fail_pivot   (fail_pivot),
      .fail_overflow(fail_overflow),
      .fail_column  (fail_column),
      .stall_count  (stall_count),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .out_last     (out_last)
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycles++;
    problem_cycles++;
    if (problem_cycles > watchdog) $fatal(1, "watchdog: problem stuck after %0d cycles", problem_cycles);
  end

  // No transfer is offered while the engine is in reset
  always @(posedge clk) begin
    if (!rst_n && (in_ready || out_valid)) begin
      mismatches++;
      $display("ERROR: handshake active in reset");
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    out_ready <= stress ? ($urandom_range(99) < 60) : 1'b1;
  end

  // Compare every beat with the model's records
  always @(posedge clk) begin
    if (rst_n && monitor_on && out_valid && out_ready) begin
      if (beats_seen >= beats.size()) begin
        mismatches++;
        $display("ERROR: beat %0d beyond the expected records", beats_seen);
      end else if (out_data !== beats[beats_seen] || out_last !== (beats_seen % BEATS == BEATS - 1)) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("MISMATCH column %0d beat %0d", beats_seen / BEATS, beats_seen % BEATS);
          for (int word = 0; word < 8; word++)
            if (out_data[word*32+:32] !== beats[beats_seen][word*32+:32])
              $display("  word %0d: got %08h expected %08h", (beats_seen % BEATS) * 8 + word,
                       out_data[word*32+:32], beats[beats_seen][word*32+:32]);
        end
      end
      beats_seen++;
    end
  end

  // Read one problem's vertices and expected records
  task automatic load_problem(input int index);
    int file;
    int code;
    logic [31:0] word;
    logic [AMV_ASM_COL_W-1:0] vertex;
    logic [255:0] beat;
    vertices.delete();
    beats.delete();
    file = $fopen($sformatf("%s/vertices_%0d.txt", build_dir, index), "r");
    if (file == 0) $fatal(1, "cannot open vertices_%0d.txt", index);
    while (1) begin
      for (int slot = 0; slot < 6; slot++) begin
        code = $fscanf(file, "%h", word);
        vertex[slot*32+:32] = word;
      end
      if (code != 1) break;
      vertices.push_back(vertex);
    end
    $fclose(file);
    file = $fopen($sformatf("%s/records_%0d.txt", build_dir, index), "r");
    if (file == 0) $fatal(1, "cannot open records_%0d.txt", index);
    while (1) begin
      for (int position = 0; position < RECORD_WORDS; position++) begin
        code = $fscanf(file, "%h", word);
        beat[(position%8)*32+:32] = word;
        if (position % 8 == 7 && code == 1) beats.push_back(beat);
      end
      if (code != 1) break;
    end
    $fclose(file);
  endtask

  // Note each transfer at the clock edge, so the driver can wait for it race-free
  always @(posedge clk) in_taken <= in_valid && in_ready;

  // Feed the vertices, with random gaps under stress; inputs change at the falling edge
  task automatic drive_vertices();
    for (int index = 0; index < vertices.size(); index++) begin
      @(negedge clk);
      if (stress) begin
        while ($urandom_range(99) < 30) @(negedge clk);
      end
      in_valid = 1'b1;
      in_data = vertices[index];
      @(negedge clk);
      while (!in_taken) @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  task automatic start_problem(input int n, input int p);
    @(posedge clk);
    while (busy) @(posedge clk);
    cfg_n <= n[AMV_VERTEX_W-1:0];
    cfg_p <= p[AMV_BAND_W-1:0];
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Run one problem to done and check records and flags
  task automatic run_problem(input int n, input int p, input string mode, input int pivot,
                             input int overflow, input int column, input string name);
    int start_cycle;
    int errors_before;
    errors_before = mismatches;
    stress = (mode != "rate");
    watchdog = n * CYCLES_PER_COLUMN_LIMIT + 1000;
    problem_cycles = 0;
    beats_seen = 0;
    monitor_on = 1'b1;
    start_problem(n, p);
    start_cycle = cycles;
    fork
      drive_vertices();
      begin
        @(posedge clk);
        while (!done) @(posedge clk);
      end
    join
    if (beats_seen != beats.size()) begin
      mismatches++;
      $display("ERROR: %s: %0d beats of %0d", name, beats_seen, beats.size());
    end
    if (fail_pivot !== pivot[0] || fail_overflow !== overflow[0]
        || ((pivot || overflow) && fail_column !== column[AMV_VERTEX_W-1:0])) begin
      mismatches++;
      $display("ERROR: %s: flags pivot %0b overflow %0b column %0d, expected %0d %0d %0d", name,
               fail_pivot, fail_overflow, fail_column, pivot, overflow, column);
    end
    $display("tb_ldlt_engine: %s n %0d p %0d %s: %0d cycles, %0.2f per column, %0d stall cycles, %0d errors",
             name, n, p, mode, cycles - start_cycle, real'(cycles - start_cycle) / n, stall_count,
             mismatches - errors_before);
  endtask

  // Reset part-way through a problem, then start again in the first cycle after reset
  task automatic run_reset(input int n, input int p, input string name);
    stress = 1'b1;
    watchdog = n * CYCLES_PER_COLUMN_LIMIT + 1000;
    problem_cycles = 0;
    beats_seen = 0;
    monitor_on = 1'b1;
    start_problem(n, p);
    fork
      begin : feed
        drive_vertices();
      end
      begin
        while (beats_seen < (n / 3) * BEATS) @(posedge clk);
        disable feed;
      end
    join
    rst_n <= 1'b0;
    in_valid = 1'b0;
    monitor_on = 1'b0;
    repeat (3) @(posedge clk);
    if (busy || out_valid || in_ready) begin
      mismatches++;
      $display("ERROR: %s: engine active in reset", name);
    end
    rst_n <= 1'b1;
    $display("tb_ldlt_engine: %s: reset after %0d beats", name, beats_seen);
    cfg_n <= n[AMV_VERTEX_W-1:0];
    cfg_p <= p[AMV_BAND_W-1:0];
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    beats_seen = 0;
    monitor_on = 1'b1;
    fork
      drive_vertices();
      begin
        @(posedge clk);
        while (!done) @(posedge clk);
      end
    join
    if (beats_seen != beats.size()) begin
      mismatches++;
      $display("ERROR: %s: %0d beats of %0d after reset", name, beats_seen, beats.size());
    end
    $display("tb_ldlt_engine: %s: problem after reset finished, %0d errors so far", name, mismatches);
  endtask

  initial begin
    int file;
    int code;
    int index;
    int n, p, pivot, overflow, column;
    string mode, name;
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "missing +build=<dir>");
    watchdog = 1000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    file = $fopen({build_dir, "/problems.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/problems.txt", build_dir);
    index = 0;
    while (1) begin
      code = $fscanf(file, "%d %d %s %d %d %d %s", n, p, mode, pivot, overflow, column, name);
      if (code != 7) break;
      load_problem(index);
      $display("tb_ldlt_engine: %s loaded, %0d vertices, %0d beats", name, vertices.size(), beats.size());
      if (mode == "reset") run_reset(n, p, name);
      else run_problem(n, p, mode, pivot, overflow, column, name);
      index++;
    end
    $fclose(file);

    if (index == 0) $fatal(1, "no problems run");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("TEST PASSED");
    $finish;
  end

endmodule
