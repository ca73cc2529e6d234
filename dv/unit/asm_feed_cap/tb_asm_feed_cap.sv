// Feeder and assembly cores at the four-point cap
module tb_asm_feed_cap;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"

  localparam int RUN_CYCLES = 400000;
  localparam int ENGINE_COLUMN_CYCLES = 111;
  localparam int MAX_RECORDS = 512;

  logic                           clk;
  logic                           rst_n = 1'b1;

  `include "amv_feeder_wiring.svh"

  // Program load and records
  logic                           prog_wr_en;
  logic [                    7:0] prog_wr_addr;
  logic [                   63:0] prog_wr_data;
  logic [                    1:0] asm_busy;
  logic [                    1:0] asm_overflow;
  logic [                    1:0] col_valid;
  logic [                  383:0] col_data;

  for (genvar core = 0; core < 2; core++) begin : g_core
    amv_asm_core u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .asm_start    (asm_start[core]),
        .asm_grid_rows(asm_grid_rows),
        .asm_busy     (asm_busy[core]),
        .asm_done     (asm_done[core]),
        .asm_overflow (asm_overflow[core]),
        .prog_wr_en   (prog_wr_en),
        .prog_wr_addr (prog_wr_addr),
        .prog_wr_data (prog_wr_data),
        .cfg_valid    (cfg_valid[core]),
        .cfg_ready    (cfg_ready[core]),
        .cfg_data     (cfg_data[core*32+:32]),
        .data_valid   (data_valid[core]),
        .data_ready   (data_ready[core]),
        .data_data    (data_data[core*35+:35]),
        .col_valid    (col_valid[core]),
        .col_ready    (1'b1),
        .col_data     (col_data[core*192+:192])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  string build_dir;
  int cycle;
  int errors;
  int case_start;
  int grid_cols;
  int grid_rows;
  int prev_present;
  int bin_set_of_case;
  int exp_cfg_count[2];
  int exp_data_count[2];
  logic [31:0] exp_cfg[2][$];
  logic [34:0] exp_data[2][$];
  int warp_requests;
  logic [191:0] exp_records_0[0:MAX_RECORDS-1];
  logic [191:0] exp_records_1[0:MAX_RECORDS-1];
  int received[2];
  int record_cycle[2][0:MAX_RECORDS-1];

  logic wrote_map;
  logic done_seen;
  always @(posedge clk) begin
    wrote_map <= map_wr_valid && map_wr_ready;
    done_seen <= feed_done;
  end

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > RUN_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", RUN_CYCLES);
  end

  // Count warp reads at the memory port
  always @(posedge clk) begin
    if (rst_n && memory.m_arvalid && memory.m_arready && memory.m_arid == AMV_RID_FEED_WARP) begin
      warp_requests++;
    end
  end

  // Count cycles inside a problem in which a core finds no data word waiting. The drain
  // after the last end word has no word to wait for, so it is left out.
  int starved[2];
  for (genvar core = 0; core < 2; core++) begin : g_starve
    always @(posedge clk) begin
      if (rst_n && received[core] % (grid_cols * grid_rows) != 0 &&
          received[core] != 2 * grid_cols * grid_rows - 1 &&
          !(core == 0 ? g_core[0].u_core.data_out_valid : g_core[1].u_core.data_out_valid)) begin
        starved[core]++;
      end
    end
  end

  // Check the records as they leave the cores
  for (genvar core = 0; core < 2; core++) begin : g_check
    always @(posedge clk) begin
      if (rst_n && col_valid[core]) begin
        if (received[core] >= 2 * grid_cols * grid_rows) begin
          $error("core %0d: record %0d beyond the expected", core, received[core]);
          errors++;
        end else begin
          logic [191:0] expected;
          expected = (core == 0) ? exp_records_0[received[core]] : exp_records_1[received[core]];
          if (col_data[core*192+:192] !== expected) begin
            $error("core %0d: record %0d is %h, expected %h", core, received[core],
                   col_data[core*192+:192], expected);
            errors++;
          end
          record_cycle[core][received[core]] = cycle;
        end
        received[core]++;
      end
    end
  end

  `include "amv_feeder_cases.svh"

  task automatic load_program();
    logic [63:0] program_words[0:255];
    $readmemh({build_dir, "/program.hex"}, program_words);
    for (int index = 0; index < 256; index++) begin
      @(negedge clk);
      prog_wr_en = 1'b1;
      prog_wr_addr = index[7:0];
      prog_wr_data = program_words[index];
    end
    @(negedge clk);
    prog_wr_en = 1'b0;
  endtask

  // Mean record interval over vertices whose cell and the vertex above are inside the grid
  task automatic measure(input int core, input int problem, output int total, output int count);
    int vertices;
    vertices = grid_cols * grid_rows;
    total = 0;
    count = 0;
    for (int k = 1; k < vertices; k++) begin
      int column;
      int row;
      column = k / grid_rows;
      row = k % grid_rows;
      if (row >= 1 && row < grid_rows - 1 && column < grid_cols - 1) begin
        total += record_cycle[core][problem*vertices+k] - record_cycle[core][problem*vertices+k-1];
        count++;
      end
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
    memory.dram.ar_ready_percent = 90;
    memory.dram.r_valid_percent = 90;
    memory.dram.read_latency_max = 60;
    warp_requests = 0;
    // Fall behind the design's processes, so that its asynchronous resets act on the random
    // start state
    #0 rst_n = 1'b0;
    feed_start = 1'b0;
    feed_abort = 1'b0;
    map_set_busy = 2'b00;
    map_wr_valid = 1'b0;
    prog_wr_en = 1'b0;
    prog_wr_addr = '0;
    prog_wr_data = '0;
    received[0] = 0;
    received[1] = 0;
    starved[0] = 0;
    starved[1] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("loading the program");
    load_program();
    load_case("cap");
    $readmemh({build_dir, "/cap.rec0"}, exp_records_0);
    $readmemh({build_dir, "/cap.rec1"}, exp_records_1);
    write_maps("cap", -1);

    $display("cap: %0dx%0d grid, four matches in every cell", grid_cols, grid_rows);
    map_set_busy[bin_set_of_case] = 1'b1;
    @(negedge clk);
    feed_start = 1'b1;
    case_start = cycle;
    @(negedge clk);
    feed_start = 1'b0;
    @(negedge clk iff done_seen);
    map_set_busy = 2'b00;
    $display("cap: solve assembled in %0d cycles, cores waited for data words %0d and %0d cycles",
             cycle - case_start, starved[0], starved[1]);

    for (int core = 0; core < 2; core++) begin
      if (received[core] != 2 * grid_cols * grid_rows) begin
        $error("core %0d: %0d records, expected %0d", core, received[core], 2 * grid_cols * grid_rows);
        errors++;
      end
      if (starved[core] != 0) begin
        $error("core %0d: the feeder held the core back for %0d cycles", core, starved[core]);
        errors++;
      end
      if (asm_overflow[core]) begin
        $error("core %0d: overflow", core);
        errors++;
      end
      for (int problem = 0; problem < 2; problem++) begin
        int total;
        int count;
        measure(core, problem, total, count);
        $display("core %0d problem %0d: %0d.%02d cycles per vertex over %0d vertices at the cap",
                 core, problem, total / count, (100 * total / count) % 100, count);
        if (total > ENGINE_COLUMN_CYCLES * count) begin
          $error("core %0d problem %0d: slower than the engine's column", core, problem);
          errors++;
        end
      end
    end
    if (cl_illegal_seen) begin
      $error("arbiter saw an illegal request");
      errors++;
    end

    memory.dram.report();
    errors += memory.dram.error_count;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
