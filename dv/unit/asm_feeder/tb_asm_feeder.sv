// Assembly feeder unit test
module tb_asm_feeder;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"

  localparam int CASE_CYCLES = 400000;
  localparam int MAX_WORDS = 40000;
  localparam int CORE_CYCLES_PER_VERTEX = 95;
  localparam logic [2:0] END_TAG = 3'd4;

  logic                           clk;
  logic                           rst_n = 1'b1;

  `include "amv_feeder_wiring.svh"

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test state
  string build_dir;
  int cycle;
  int errors;
  int case_start;
  int ready_rate;

  // Case contents
  int grid_cols;
  int grid_rows;
  int prev_present;
  int bin_set_of_case;
  int exp_cfg_count[2];
  int exp_data_count[2];
  logic [31:0] exp_cfg[2][$];
  logic [34:0] exp_data[2][$];
  int warp_requests;

  // Core models
  int cfg_seen[2];
  int data_seen[2];
  int starts[2];
  int dones[2];
  int done_due[2];
  int first_word_cycle[2];
  int last_word_cycle[2];

  // Map write handshakes, seen at the clock edge
  logic wrote_map;
  logic wrote_while_busy;
  always @(posedge clk) begin
    wrote_map <= map_wr_valid && map_wr_ready;
    wrote_while_busy <= map_wr_valid && map_wr_ready && feed_busy;
  end

  logic done_seen;
  logic ack_seen;
  always @(posedge clk) begin
    done_seen <= feed_done;
    ack_seen <= feed_abort_ack;
  end

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (case_start > 0 && cycle - case_start > CASE_CYCLES) begin
      $fatal(1, "watchdog: case not finished after %0d cycles", CASE_CYCLES);
    end
  end

  // Count warp reads at the memory port
  always @(posedge clk) begin
    if (rst_n && memory.m_arvalid && memory.m_arready && memory.m_arid == AMV_RID_FEED_WARP) begin
      warp_requests++;
    end
  end

  // Core models: random ready, exact compare, done after the end word
  for (genvar core = 0; core < 2; core++) begin : g_core
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_ready[core] <= 1'b0;
        data_ready[core] <= 1'b0;
        asm_done[core] <= 1'b0;
      end else begin
        cfg_ready[core] <= ($urandom_range(0, 99) < ready_rate);
        data_ready[core] <= ($urandom_range(0, 99) < ready_rate);
        asm_done[core] <= 1'b0;
        if (asm_start[core]) begin
          if (starts[core] != dones[core]) begin
            $error("core %0d started before its last problem ended", core);
            errors++;
          end
          if (asm_grid_rows != grid_rows) begin
            $error("core %0d: grid rows %0d, expected %0d", core, asm_grid_rows, grid_rows);
            errors++;
          end
          starts[core]++;
        end
        if (cfg_valid[core] && cfg_ready[core]) begin
          if (cfg_seen[core] >= exp_cfg_count[core]) begin
            $error("core %0d: configuration word %0d beyond the expected", core, cfg_seen[core]);
            errors++;
          end else if (cfg_data[core*32+:32] !== exp_cfg[core][cfg_seen[core]]) begin
            $error("core %0d: configuration word %0d is %h, expected %h", core, cfg_seen[core],
                   cfg_data[core*32+:32], exp_cfg[core][cfg_seen[core]]);
            errors++;
          end
          cfg_seen[core]++;
        end
        if (data_valid[core] && data_ready[core]) begin
          if (data_seen[core] >= exp_data_count[core]) begin
            $error("core %0d: data word %0d beyond the expected", core, data_seen[core]);
            errors++;
          end else if (data_data[core*35+:35] !== exp_data[core][data_seen[core]]) begin
            $error("core %0d: data word %0d is %h, expected %h", core, data_seen[core],
                   data_data[core*35+:35], exp_data[core][data_seen[core]]);
            errors++;
          end
          if (data_seen[core] == 0) first_word_cycle[core] = cycle;
          last_word_cycle[core] = cycle;
          if (data_data[core*35+32+:3] == END_TAG) done_due[core] = cycle + $urandom_range(3, 40);
          data_seen[core]++;
        end
        if (done_due[core] > 0 && cycle >= done_due[core] && starts[core] > dones[core]) begin
          asm_done[core] <= 1'b1;
          dones[core]++;
          done_due[core] = 0;
        end
      end
    end
  end

  `include "amv_feeder_cases.svh"

  task automatic clear_models();
    for (int core = 0; core < 2; core++) begin
      cfg_seen[core] = 0;
      data_seen[core] = 0;
      starts[core] = 0;
      dones[core] = 0;
      done_due[core] = 0;
      first_word_cycle[core] = 0;
      last_word_cycle[core] = 0;
    end
    warp_requests = 0;
  endtask

  task automatic start_feed();
    map_set_busy[bin_set_of_case] = 1'b1;
    @(negedge clk);
    feed_start = 1'b1;
    @(negedge clk);
    feed_start = 1'b0;
    case_start = cycle;
  endtask

  task automatic check_case(input string name);
    for (int core = 0; core < 2; core++) begin
      if (cfg_seen[core] != exp_cfg_count[core] || data_seen[core] != exp_data_count[core]) begin
        $error("%s: core %0d took %0d and %0d words, expected %0d and %0d", name, core,
               cfg_seen[core], data_seen[core], exp_cfg_count[core], exp_data_count[core]);
        errors++;
      end
      if (starts[core] != 2 || dones[core] != 2) begin
        $error("%s: core %0d had %0d starts and %0d ends", name, core, starts[core], dones[core]);
        errors++;
      end
    end
    if (!prev_present && warp_requests != 0) begin
      $error("%s: %0d warp reads without a previous warp", name, warp_requests);
      errors++;
    end
    if (cl_illegal_seen) begin
      $error("%s: arbiter saw an illegal request", name);
      errors++;
    end
  endtask

  // Run one case; a writer waits on the busy set meanwhile
  task automatic run_case(input string name, input int ready_pct, input int latency);
    int blocked_taken;
    load_case(name);
    write_maps(name, -1);
    clear_models();
    ready_rate = ready_pct;
    memory.dram.read_latency_max = latency;
    start_feed();
    blocked_taken = 0;
    fork
      begin
        @(negedge clk iff done_seen);
      end
      begin
        repeat (50) @(negedge clk);
        map_wr_valid = 1'b1;
        map_wr_set = bin_set_of_case[0];
        map_wr_view = 1'b0;
        map_wr_vertex = 15'd20000;
        map_wr_saliency = 16'h1234;
        map_wr_edge = 16'h5678;
        @(negedge clk iff wrote_map);
        if (wrote_while_busy) begin
          $error("%s: map write to the busy set taken during the solve", name);
          errors++;
        end
        map_wr_valid = 1'b0;
        blocked_taken = 1;
      end
    join_any
    repeat (45) @(negedge clk);
    map_set_busy = 2'b00;
    wait fork;
    repeat (2) @(negedge clk);
    check_case(name);
    $display("%s: %0d and %0d data words checked in %0d cycles, %0d errors so far", name,
             data_seen[0], data_seen[1], last_word_cycle[1] - case_start, errors);
  endtask

  // Reset in mid-traffic, then start a case in the first cycle after it
  task automatic reset_case(input string name, input string next_name, input int after);
    load_case(next_name);
    write_maps(next_name, -1);
    load_case(name);
    write_maps(name, bin_set_of_case);
    clear_models();
    ready_rate = 60;
    memory.dram.read_latency_max = 30;
    start_feed();
    repeat (after) @(negedge clk);
    $display("%s: reset after %0d cycles with %0d and %0d words taken", name, after,
             data_seen[0], data_seen[1]);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (bin_arvalid || warp_arvalid || cfg_valid != 2'b00 || data_valid != 2'b00 || map_wr_ready) begin
      $error("transfer offered in reset");
      errors++;
    end
    map_set_busy = 2'b00;
    load_case(next_name);
    clear_models();
    @(negedge clk);
    rst_n = 1'b1;
    map_set_busy[bin_set_of_case] = 1'b1;
    feed_start = 1'b1;
    @(negedge clk);
    feed_start = 1'b0;
    case_start = cycle;
    @(negedge clk iff done_seen);
    repeat (45) @(negedge clk);
    map_set_busy = 2'b00;
    check_case(next_name);
    $display("%s after reset: %0d and %0d data words checked", next_name, data_seen[0],
             data_seen[1]);
  endtask

  // Abort in mid-traffic and check the drain
  task automatic abort_case(input string name, input int after);
    load_case(name);
    write_maps(name, -1);
    clear_models();
    ready_rate = 50;
    memory.dram.read_latency_max = 60;
    start_feed();
    repeat (after) @(negedge clk);
    feed_abort = 1'b1;
    @(negedge clk iff ack_seen);
    if (memory.dram.outstanding_reads() != 0 || memory.m_rvalid) begin
      $error("%s: abort acknowledged with %0d bursts outstanding", name,
             memory.dram.outstanding_reads());
      errors++;
    end
    feed_abort = 1'b0;
    map_set_busy = 2'b00;
    $display("%s: aborted after %0d cycles, %0d and %0d words taken, drained at cycle %0d",
             name, after, data_seen[0], data_seen[1], cycle - case_start);
    if (feed_busy) begin
      $error("%s: feeder busy after the abort", name);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "no +build=DIR");
    errors = 0;
    case_start = 0;

    // Fail every read of an address the case did not load
    memory.dram.unwritten_fails = 1'b1;
    memory.dram.fill_word = {8{32'hDEAD_BEEF}};
    memory.dram.read_latency_min = 2;
    memory.dram.ar_ready_percent = 70;
    memory.dram.r_valid_percent = 80;
    memory.dram.read_latency_max = 40;
    ready_rate = 100;
    // Fall behind the design's processes, so that its asynchronous resets act on the random
    // start state
    #0 rst_n = 1'b0;
    feed_start = 1'b0;
    feed_abort = 1'b0;
    feed_set = '0;
    feed_frame = '0;
    feed_prev_slot = 2'd0;
    feed_prev_valid = 1'b0;
    feed_scratch_base = '0;
    map_set_busy = 2'b00;
    map_wr_valid = 1'b0;
    map_wr_set = 1'b0;
    map_wr_view = 1'b0;
    map_wr_vertex = '0;
    map_wr_saliency = '0;
    map_wr_edge = '0;
    clear_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_case("base", 70, 40);
    run_case("absent", 30, 80);
    run_case("other", 50, 20);
    run_case("tall", 80, 120);
    run_case("small", 40, 10);
    run_case("wide", 60, 200);

    // Throughput with ready cores and a quick memory
    memory.dram.ar_ready_percent = 100;
    memory.dram.r_valid_percent = 100;
    run_case("full", 100, 20);
    begin
      int vertices;
      int span;
      vertices = 2 * grid_cols * grid_rows;
      span = last_word_cycle[0] > last_word_cycle[1] ? last_word_cycle[0] : last_word_cycle[1];
      span = span - (first_word_cycle[0] < first_word_cycle[1] ? first_word_cycle[0] : first_word_cycle[1]);
      $display("full: %0d cycles for %0d vertices of each core, %0d.%02d cycles per vertex", span,
               vertices, span / vertices, (100 * span / vertices) % 100);
      if (span >= CORE_CYCLES_PER_VERTEX * vertices) begin
        $error("full: the feeder is slower than the cores at the four-point cap");
        errors++;
      end
    end
    memory.dram.ar_ready_percent = 70;
    memory.dram.r_valid_percent = 80;

    reset_case("wide", "base", 3000);
    abort_case("tall", 2500);
    run_case("other", 50, 20);
    abort_case("absent", 7);
    run_case("small", 40, 10);

    memory.dram.report();
    errors += memory.dram.error_count;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
