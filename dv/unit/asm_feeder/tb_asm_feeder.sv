// Assembly feeder unit test
module tb_asm_feeder;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"

  localparam int CASE_CYCLES = 400000;
  localparam int MAX_WORDS = 40000;
  localparam int CORE_CYCLES_PER_VERTEX = 95;
  localparam logic [2:0] END_TAG = 3'd4;

  // Shadow words of the register set
  localparam int WORD_GRID_SIZE = (AMV_REG_GRID_SIZE - AMV_REG_SHADOW_FIRST) / 4;
  localparam int WORD_GRID_RECIP = (AMV_REG_GRID_RECIP - AMV_REG_SHADOW_FIRST) / 4;
  localparam int WORD_LAMBDA_T = (AMV_REG_LAMBDA_T - AMV_REG_SHADOW_FIRST) / 4;

  logic                           clk;
  logic                           rst_n = 1'b1;

  // Feeder control
  logic                           feed_start;
  logic [          AMV_SET_W-1:0] feed_set;
  logic [        AMV_FRAME_W-1:0] feed_frame;
  logic [                    1:0] feed_prev_slot;
  logic                           feed_prev_valid;
  logic [                   39:0] feed_scratch_base;
  logic                           feed_abort;
  logic                           feed_abort_ack;
  logic                           feed_done;
  logic                           feed_busy;

  // Read arbiter clients
  logic [     AMV_RD_CLIENTS-1:0] cl_arvalid;
  logic [     AMV_RD_CLIENTS-1:0] cl_arready;
  logic [  AMV_RD_CLIENTS*40-1:0] cl_araddr;
  logic [   AMV_RD_CLIENTS*8-1:0] cl_arlen;
  logic [     AMV_RD_CLIENTS-1:0] cl_rvalid;
  logic [                  255:0] cl_rdata;
  logic [                    1:0] cl_rresp;
  logic                           cl_rlast;
  logic cl_illegal;
  logic cl_illegal_seen = 1'b0;

  // Note every illegal request that an arbiter reports
  always @(posedge clk) begin
    if (cl_illegal === 1'b1) cl_illegal_seen <= 1'b1;
  end
  logic                           bin_arvalid;
  logic [                   39:0] bin_araddr;
  logic [                    7:0] bin_arlen;
  logic                           warp_arvalid;
  logic [                   39:0] warp_araddr;
  logic [                    7:0] warp_arlen;

  // Map store
  logic [                    1:0] map_set_busy;
  logic                           map_wr_valid;
  logic                           map_wr_ready;
  logic                           map_wr_set;
  logic                           map_wr_view;
  logic [                   14:0] map_wr_vertex;
  logic [                   15:0] map_wr_saliency;
  logic [                   15:0] map_wr_edge;
  logic [                    1:0] map_rd_en;
  logic                           map_rd_set;
  logic [                   29:0] map_rd_vertex;
  logic [                   63:0] map_rd_data;

  // Cores
  logic [                    1:0] asm_start;
  logic [                    6:0] asm_grid_rows;
  logic [                    1:0] asm_done;
  logic [                    1:0] cfg_valid;
  logic [                    1:0] cfg_ready;
  logic [                   63:0] cfg_data;
  logic [                    1:0] data_valid;
  logic [                    1:0] data_ready;
  logic [                   69:0] data_data;

  amv_asm_feeder dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .feed_start       (feed_start),
      .feed_set         (feed_set),
      .feed_frame       (feed_frame),
      .feed_prev_slot   (feed_prev_slot),
      .feed_prev_valid  (feed_prev_valid),
      .feed_scratch_base(feed_scratch_base),
      .feed_abort       (feed_abort),
      .feed_abort_ack   (feed_abort_ack),
      .feed_done        (feed_done),
      .feed_busy        (feed_busy),
      .bin_arvalid      (bin_arvalid),
      .bin_arready      (cl_arready[AMV_RID_FEED_BINS]),
      .bin_araddr       (bin_araddr),
      .bin_arlen        (bin_arlen),
      .bin_rvalid       (cl_rvalid[AMV_RID_FEED_BINS]),
      .bin_rdata        (cl_rdata),
      .bin_rlast        (cl_rlast),
      .warp_arvalid     (warp_arvalid),
      .warp_arready     (cl_arready[AMV_RID_FEED_WARP]),
      .warp_araddr      (warp_araddr),
      .warp_arlen       (warp_arlen),
      .warp_rvalid      (cl_rvalid[AMV_RID_FEED_WARP]),
      .warp_rdata       (cl_rdata),
      .warp_rlast       (cl_rlast),
      .map_rd_en        (map_rd_en),
      .map_rd_set       (map_rd_set),
      .map_rd_vertex    (map_rd_vertex),
      .map_rd_data      (map_rd_data),
      .asm_start        (asm_start),
      .asm_grid_rows    (asm_grid_rows),
      .asm_done         (asm_done),
      .cfg_valid        (cfg_valid),
      .cfg_ready        (cfg_ready),
      .cfg_data         (cfg_data),
      .data_valid       (data_valid),
      .data_ready       (data_ready),
      .data_data        (data_data)
  );

  amv_map_store u_maps (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_set_busy   (map_set_busy),
      .map_wr_valid   (map_wr_valid),
      .map_wr_ready   (map_wr_ready),
      .map_wr_set     (map_wr_set),
      .map_wr_view    (map_wr_view),
      .map_wr_vertex  (map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge    (map_wr_edge),
      .map_rd_en      (map_rd_en),
      .map_rd_set     (map_rd_set),
      .map_rd_vertex  (map_rd_vertex),
      .map_rd_data    (map_rd_data)
  );

  always_comb begin
    cl_arvalid = '0;
    cl_araddr = '0;
    cl_arlen = '0;
    cl_arvalid[AMV_RID_FEED_BINS] = bin_arvalid;
    cl_araddr[AMV_RID_FEED_BINS*40+:40] = bin_araddr;
    cl_arlen[AMV_RID_FEED_BINS*8+:8] = bin_arlen;
    cl_arvalid[AMV_RID_FEED_WARP] = warp_arvalid;
    cl_araddr[AMV_RID_FEED_WARP*40+:40] = warp_araddr;
    cl_arlen[AMV_RID_FEED_WARP*8+:8] = warp_arlen;
  end

  amv_unit_memory memory (
      .clk              (clk),
      .rst_n            (rst_n),
      .cl_arvalid       (cl_arvalid),
      .cl_arready       (cl_arready),
      .cl_araddr        (cl_araddr),
      .cl_arlen         (cl_arlen),
      .cl_rvalid        (cl_rvalid),
      .cl_rdata         (cl_rdata),
      .cl_rresp         (cl_rresp),
      .cl_rlast         (cl_rlast),
      .rd_illegal_valid (cl_illegal),
      .rd_illegal_client(),
      .rd_illegal_check (),
      .cl_awvalid       ('0),
      .cl_awready       (),
      .cl_awaddr        ('0),
      .cl_awlen         ('0),
      .cl_wvalid        ('0),
      .cl_wready        (),
      .cl_wdata         ('0),
      .cl_wstrb         ('0),
      .cl_bvalid        (),
      .cl_bresp         (),
      .wr_illegal_valid (),
      .wr_illegal_client(),
      .wr_illegal_check ()
  );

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

  task automatic read_hex32(input string path, input int count, output logic [31:0] words[$]);
    int file;
    logic [31:0] value;
    words.delete();
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "missing %s", path);
    for (int index = 0; index < count; index++) begin
      void'($fscanf(file, "%h", value));
      words.push_back(value);
    end
    $fclose(file);
  endtask

  task automatic read_hex35(input string path, input int count, output logic [34:0] words[$]);
    int file;
    logic [34:0] value;
    words.delete();
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "missing %s", path);
    for (int index = 0; index < count; index++) begin
      void'($fscanf(file, "%h", value));
      words.push_back(value);
    end
    $fclose(file);
  endtask

  // Load a case and build its register set and frame record
  task automatic load_case(input string name);
    int file;
    int recip, scene_cut, prev_slot;
    longint scratch;
    logic [31:0] lambdas[5];
    int dram_lines, map_lines;
    string prefix;
    prefix = {build_dir, "/", name};
    file = $fopen({prefix, ".meta"}, "r");
    if (file == 0) $fatal(1, "missing %s.meta", name);
    void'($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  grid_cols, grid_rows, recip, scene_cut, bin_set_of_case, prev_present,
                  prev_slot, scratch, lambdas[0], lambdas[1], lambdas[2], lambdas[3],
                  lambdas[4], dram_lines, map_lines, exp_cfg_count[0], exp_data_count[0],
                  exp_cfg_count[1], exp_data_count[1]));
    $fclose(file);

    memory.dram.clear_memory();
    if (memory.dram.load_file_pairs({prefix, ".dram"}) != dram_lines) begin
      $error("%s.dram does not hold %0d beats", name, dram_lines);
      errors++;
    end
    for (int core = 0; core < 2; core++) begin
      read_hex32({prefix, ".cfg", core == 0 ? "0" : "1"}, exp_cfg_count[core], exp_cfg[core]);
      read_hex35({prefix, ".data", core == 0 ? "0" : "1"}, exp_data_count[core], exp_data[core]);
    end

    // Unused fields carry noise, which the feeder must ignore
    for (int word = 0; word < AMV_SET_W / 32; word++) feed_set[word*32+:32] = $urandom;
    feed_set[WORD_GRID_SIZE*32+:32] = {9'd0, grid_rows[6:0], 8'd0, grid_cols[7:0]};
    feed_set[WORD_GRID_RECIP*32+:32] = recip;
    for (int index = 0; index < 5; index++) feed_set[(WORD_LAMBDA_T+index)*32+:32] = lambdas[index];
    for (int bit_index = 0; bit_index < AMV_FRAME_W; bit_index++) feed_frame[bit_index] = $urandom_range(0, 1);
    feed_frame[AMV_FRAME_SCENE_CUT_BIT] = scene_cut[0];
    feed_frame[AMV_FRAME_BIN_SET_BIT] = bin_set_of_case[0];
    feed_prev_slot = prev_slot[1:0];
    feed_prev_valid = prev_present[0];
    feed_scratch_base = scratch[39:0];
  endtask

  // Write the maps of a case through the write port, one set or both
  task automatic write_maps(input string name, input int only_set);
    int file;
    int set_index, view, vertex, saliency, edge_value;
    int lines;
    file = $fopen({build_dir, "/", name, ".map"}, "r");
    if (file == 0) $fatal(1, "missing %s.map", name);
    lines = 0;
    while ($fscanf(file, "%h %h %h %h %h", set_index, view, vertex, saliency, edge_value) == 5) begin
      if (only_set >= 0 && set_index != only_set) continue;
      @(negedge clk);
      map_wr_valid = 1'b1;
      map_wr_set = set_index[0];
      map_wr_view = view[0];
      map_wr_vertex = vertex[14:0];
      map_wr_saliency = saliency[15:0];
      map_wr_edge = edge_value[15:0];
      @(negedge clk iff wrote_map);
      map_wr_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) @(negedge clk);
      lines++;
    end
    $fclose(file);
    $display("%s: %0d map samples written", name, lines);
  endtask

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
