// Feeder and assembly cores at the four-point cap
module tb_asm_feed_cap;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"

  localparam int RUN_CYCLES = 400000;
  localparam int ENGINE_COLUMN_CYCLES = 111;
  localparam int MAX_RECORDS = 512;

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
