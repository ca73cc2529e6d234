// Solve stage unit test

`timescale 1ns / 1ps

module tb_solve_stage;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"

  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int LEN_W = 8;
  localparam int ID_W = 4;
  localparam int SET_WORDS = AMV_SET_W / 32;
  localparam int WARP_ROWS = 112;
  localparam int WATCHDOG_CYCLES = 40_000_000;
  localparam int SOLVE_LIMIT = 12_000_000;
  localparam int TARGET_CYCLES = 7_000_000;
  localparam int MISS_LIST = 20;
  localparam logic [39:0] WARP_OFFSET = 40'h270_0000;
  localparam logic [39:0] WARP_SLOT = 40'h5_4000;
  localparam logic [39:0] WARP_PROBLEM = 40'h1_5000;
  localparam int HALF_PIXEL = 2048;
  localparam int CORES = 2;

  // Arbiter slots of the stage's clients
  localparam int RD_FIRST = AMV_RID_SOLVER0;
  localparam int WR_FIRST = AMV_WID_SOLVER0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #0.8335 clk = ~clk;

  // Assertions held off up to the first clock edge
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, clk,)

  // Stage ports
  logic [39:0] scratch_base;
  logic solve_start;
  logic [AMV_SET_W-1:0] solve_set;
  logic [AMV_FRAME_W-1:0] solve_frame;
  logic [1:0] solve_warp_slot;
  logic [1:0] solve_prev_slot;
  logic solve_prev_valid;
  logic solve_done;
  logic solve_failed;
  logic solve_busy;
  logic solve_abort_req;
  logic solve_abort_ack;
  logic [31:0] solve_cycles;
  logic solve_cycles_load;
  logic [1:0] bin_set_busy;
  logic prog_wr_en;
  logic [7:0] prog_wr_addr;
  logic [63:0] prog_wr_data;
  logic map_wr_valid;
  logic map_wr_ready;
  logic map_wr_set;
  logic map_wr_view;
  logic [14:0] map_wr_vertex;
  logic [15:0] map_wr_saliency;
  logic [15:0] map_wr_edge;
  logic [3:0] st_arvalid;
  logic [3:0] st_arready;
  logic [4*ADDR_W-1:0] st_araddr;
  logic [4*LEN_W-1:0] st_arlen;
  logic [3:0] st_awvalid;
  logic [3:0] st_awready;
  logic [4*ADDR_W-1:0] st_awaddr;
  logic [4*LEN_W-1:0] st_awlen;
  logic [3:0] st_wvalid;
  logic [3:0] st_wready;
  logic [4*DATA_W-1:0] st_wdata;
  logic [4*STRB_W-1:0] st_wstrb;

  // Arbiter client sides
  logic [AMV_RD_CLIENTS-1:0] rd_arvalid;
  logic [AMV_RD_CLIENTS-1:0] rd_arready;
  logic [AMV_RD_CLIENTS*ADDR_W-1:0] rd_araddr;
  logic [AMV_RD_CLIENTS*LEN_W-1:0] rd_arlen;
  logic [AMV_RD_CLIENTS-1:0] rd_rvalid;
  logic [DATA_W-1:0] rd_rdata;
  logic [1:0] rd_rresp;
  logic rd_rlast;
  logic [AMV_WR_CLIENTS-1:0] wr_awvalid;
  logic [AMV_WR_CLIENTS-1:0] wr_awready;
  logic [AMV_WR_CLIENTS*ADDR_W-1:0] wr_awaddr;
  logic [AMV_WR_CLIENTS*LEN_W-1:0] wr_awlen;
  logic [AMV_WR_CLIENTS-1:0] wr_wvalid;
  logic [AMV_WR_CLIENTS-1:0] wr_wready;
  logic [AMV_WR_CLIENTS*DATA_W-1:0] wr_wdata;
  logic [AMV_WR_CLIENTS*STRB_W-1:0] wr_wstrb;
  logic [AMV_WR_CLIENTS-1:0] wr_bvalid;
  logic [1:0] wr_bresp;

  // Case description, from NAME.meta
  string build;
  int grid_cols;
  int grid_rows;
  int bin_set;
  int prev_valid;
  int prev_slot;
  int warp_slot;
  int scene_cut;
  int scratch_page;
  int expect_failed;
  int exact;

  // Results
  int cycle = 0;
  int errors = 0;
  int done_count = 0;
  int ack_count = 0;
  int start_cycle = 0;
  int end_cycle = 0;
  int map_percent = 70;
  logic [63:0] first_map;
  logic [31:0] expect_words[$];
  logic [31:0] reference[$];

  // Assembly records of the full-size case against the model's, core by core
  bit check_records = 1'b0;
  logic [AMV_ASM_COL_W-1:0] model_records[4*AMV_VERTEX_MAX];
  int records_seen[CORES];
  int record_mismatches = 0;

  amv_solve_stage u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .scratch_base     (scratch_base),
      .solve_start      (solve_start),
      .solve_set        (solve_set),
      .solve_frame      (solve_frame),
      .solve_warp_slot  (solve_warp_slot),
      .solve_prev_slot  (solve_prev_slot),
      .solve_prev_valid (solve_prev_valid),
      .solve_done       (solve_done),
      .solve_failed     (solve_failed),
      .solve_busy       (solve_busy),
      .solve_abort_req  (solve_abort_req),
      .solve_abort_ack  (solve_abort_ack),
      .solve_cycles     (solve_cycles),
      .solve_cycles_load(solve_cycles_load),
      .bin_set_busy     (bin_set_busy),
      .prog_wr_en       (prog_wr_en),
      .prog_wr_addr     (prog_wr_addr),
      .prog_wr_data     (prog_wr_data),
      .map_wr_valid     (map_wr_valid),
      .map_wr_ready     (map_wr_ready),
      .map_wr_set       (map_wr_set),
      .map_wr_view      (map_wr_view),
      .map_wr_vertex    (map_wr_vertex),
      .map_wr_saliency  (map_wr_saliency),
      .map_wr_edge      (map_wr_edge),
      .rd_arvalid       (st_arvalid),
      .rd_arready       (st_arready),
      .rd_araddr        (st_araddr),
      .rd_arlen         (st_arlen),
      .rd_rvalid        (rd_rvalid[RD_FIRST+:4]),
      .rd_rdata         (rd_rdata),
      .rd_rresp         (rd_rresp),
      .rd_rlast         (rd_rlast),
      .wr_awvalid       (st_awvalid),
      .wr_awready       (st_awready),
      .wr_awaddr        (st_awaddr),
      .wr_awlen         (st_awlen),
      .wr_wvalid        (st_wvalid),
      .wr_wready        (st_wready),
      .wr_wdata         (st_wdata),
      .wr_wstrb         (st_wstrb),
      .wr_bvalid        (wr_bvalid[WR_FIRST+:4]),
      .wr_bresp         (wr_bresp)
  );

  // Read slots 2 to 5 and write slots 1 to 4 belong to the stage
  assign rd_arvalid = {1'b0, st_arvalid, 2'b00};
  assign rd_araddr = {{ADDR_W{1'b0}}, st_araddr, {(2 * ADDR_W) {1'b0}}};
  assign rd_arlen = {{LEN_W{1'b0}}, st_arlen, {(2 * LEN_W) {1'b0}}};
  assign st_arready = rd_arready[RD_FIRST+:4];
  assign wr_awvalid = {2'b00, st_awvalid, 1'b0};
  assign wr_awaddr = {{(2 * ADDR_W) {1'b0}}, st_awaddr, {ADDR_W{1'b0}}};
  assign wr_awlen = {{(2 * LEN_W) {1'b0}}, st_awlen, {LEN_W{1'b0}}};
  assign wr_wvalid = {2'b00, st_wvalid, 1'b0};
  assign wr_wdata = {{(2 * DATA_W) {1'b0}}, st_wdata, {DATA_W{1'b0}}};
  assign wr_wstrb = {{(2 * STRB_W) {1'b0}}, st_wstrb, {STRB_W{1'b0}}};
  assign st_awready = wr_awready[WR_FIRST+:4];
  assign st_wready = wr_wready[WR_FIRST+:4];

  amv_unit_memory memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .cl_arvalid        (rd_arvalid),
      .cl_arready        (rd_arready),
      .cl_araddr         (rd_araddr),
      .cl_arlen          (rd_arlen),
      .cl_rvalid         (rd_rvalid),
      .cl_rdata          (rd_rdata),
      .cl_rresp          (rd_rresp),
      .cl_rlast          (rd_rlast),
      .rd_illegal_valid  (),
      .rd_illegal_client (),
      .rd_illegal_check  (),
      .cl_awvalid        (wr_awvalid),
      .cl_awready        (wr_awready),
      .cl_awaddr         (wr_awaddr),
      .cl_awlen          (wr_awlen),
      .cl_wvalid         (wr_wvalid),
      .cl_wready         (wr_wready),
      .cl_wdata          (wr_wdata),
      .cl_wstrb          (wr_wstrb),
      .cl_bvalid         (wr_bvalid),
      .cl_bresp          (wr_bresp),
      .wr_illegal_valid  (),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Report the progress of long solves
  always @(posedge clk) begin
    if (solve_busy && cycle > start_cycle && (cycle - start_cycle) % 500_000 == 0) begin
      $display("[%0d] solving for %0d cycles, %0d write responses so far", cycle,
               cycle - start_cycle, memory.dram.b_count);
    end
  end

  // Stage outcomes: exactly one of done and abort acknowledgement per solve
  always @(posedge clk) begin
    if (rst_n && solve_done) begin
      done_count++;
      end_cycle = cycle;
    end
    if (rst_n && solve_abort_ack) ack_count++;
    if (rst_n && solve_done && solve_abort_ack) begin
      $error("done and abort acknowledgement in one cycle");
      errors++;
    end
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [39:0] slot_word(int slot, int problem, int column, int row);
    return {scratch_page[27:0], 12'h000} + WARP_OFFSET + WARP_SLOT * slot + WARP_PROBLEM * problem
         + 4 * (WARP_ROWS * column + row);
  endfunction

  // Memory timing: random latency, backpressure and reordering across IDs
  task automatic memory_random();
    memory.dram.aw_ready_percent = 70;
    memory.dram.w_ready_percent = 70;
    memory.dram.ar_ready_percent = 70;
    memory.dram.r_valid_percent = 80;
    memory.dram.read_latency_min = 4;
    memory.dram.read_latency_max = 120;
    memory.dram.write_latency_min = 2;
    memory.dram.write_latency_max = 150;
    memory.dram.read_interleave = 1'b1;
  endtask

  // Memory timing of the full-size measurement: DRAM latency with mild backpressure
  task automatic memory_measure();
    memory.dram.aw_ready_percent = 90;
    memory.dram.w_ready_percent = 90;
    memory.dram.ar_ready_percent = 90;
    memory.dram.r_valid_percent = 90;
    memory.dram.read_latency_min = 80;
    memory.dram.read_latency_max = 160;
    memory.dram.write_latency_min = 20;
    memory.dram.write_latency_max = 100;
    memory.dram.read_interleave = 1'b1;
  endtask

  task automatic clear_inputs();
    solve_start <= 1'b0;
    solve_abort_req <= 1'b0;
    prog_wr_en <= 1'b0;
    map_wr_valid <= 1'b0;
    bin_set_busy <= 2'b00;
  endtask

  // Load the microcode through the program port
  task automatic load_program();
    logic [63:0] image[AMV_PROG_DEPTH];
    foreach (image[i]) image[i] = '0;
    $readmemh({build, "/program.hex"}, image);
    for (int i = 0; i < AMV_PROG_DEPTH; i++) begin
      @(negedge clk);
      prog_wr_en <= 1'b1;
      prog_wr_addr <= 8'(i);
      prog_wr_data <= image[i];
    end
    @(negedge clk);
    prog_wr_en <= 1'b0;
  endtask

  // Read a case: context, memory image and the maps written through the store port
  task automatic load_case(string name, bit with_maps = 1'b1);
    int fd;
    int count;
    int maps = 0;
    logic [31:0] words[SET_WORDS];
    int set_index, view, vertex, saliency, edge_value;

    fd = $fopen({build, "/", name, ".meta"}, "r");
    if (fd == 0) $fatal(1, "missing %s.meta in %s", name, build);
    count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", grid_cols, grid_rows, bin_set, prev_valid,
                    prev_slot, warp_slot, scene_cut, scratch_page, expect_failed, exact);
    $fclose(fd);
    if (count != 10) $fatal(1, "bad %s.meta", name);

    if (memory.dram.load_file_pairs({build, "/", name, ".dram"}) == 0) begin
      $fatal(1, "empty %s.dram", name);
    end

    $readmemh({build, "/", name, ".set"}, words);
    for (int i = 0; i < SET_WORDS; i++) solve_set[32*i+:32] = words[i];
    solve_frame = '0;
    solve_frame[AMV_FRAME_SCENE_CUT_BIT] = 1'(scene_cut);
    solve_frame[AMV_FRAME_BIN_SET_BIT] = 1'(bin_set);
    scratch_base = {28'(scratch_page), 12'h000};

    fd = $fopen({build, "/", name, ".map"}, "r");
    while (with_maps && $fscanf(fd, "%h %h %h %h %h", set_index, view, vertex, saliency, edge_value) == 5) begin
      if (maps == 0) first_map = {set_index[3:0], view[3:0], vertex[15:0], saliency[15:0], edge_value[15:0]};
      @(negedge clk);
      while (!chance(map_percent)) @(negedge clk);
      map_wr_valid <= 1'b1;
      map_wr_set <= 1'(set_index);
      map_wr_view <= 1'(view);
      map_wr_vertex <= 15'(vertex);
      map_wr_saliency <= 16'(saliency);
      map_wr_edge <= 16'(edge_value);
      @(posedge clk iff map_wr_ready);
      map_wr_valid <= 1'b0;
      maps++;
    end
    $fclose(fd);
    @(negedge clk);
    map_wr_valid <= 1'b0;
    $display("[%0d] case %s: %0dx%0d grid, band %0d, bin set %0d, previous warp %s, %0d map samples",
             cycle, name, grid_cols, grid_rows, grid_rows + 1, bin_set,
             prev_valid ? "present" : "absent", maps);
  endtask

  // Start pulse with the frame context; the bin set stays busy until the end
  task automatic pulse_start();
    @(negedge clk);
    solve_warp_slot <= 2'(warp_slot);
    solve_prev_slot <= 2'(prev_slot);
    solve_prev_valid <= 1'(prev_valid);
    solve_start <= 1'b1;
    bin_set_busy <= 2'b01 << bin_set;
    start_cycle = cycle;
    @(negedge clk);
    solve_start <= 1'b0;
  endtask

  task automatic wait_end(output bit acked);
    int waited = 0;
    acked = 1'b0;
    forever begin
      @(posedge clk);
      if (solve_done) break;
      if (solve_abort_ack) begin
        acked = 1'b1;
        break;
      end
      waited++;
      if (waited > SOLVE_LIMIT) $fatal(1, "solve did not end within %0d cycles", SOLVE_LIMIT);
    end
    @(negedge clk);
    bin_set_busy <= 2'b00;
  endtask

  // Read a file of hex words, one a line, and stop the test on a missing file, a word that is
  // not a number or a wrong count
  function automatic void read_words(string path, int count, ref logic [31:0] words[$]);
    int fd;
    logic [31:0] value;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "missing %s", path);
    while ($fscanf(fd, "%h", value) == 1) begin
      if ($isunknown(value)) $fatal(1, "%s: word %0d is not a number", path, words.size());
      words.push_back(value);
    end
    $fclose(fd);
    if (words.size() != count) begin
      $fatal(1, "%s holds %0d words, %0d expected", path, words.size(), count);
    end
  endfunction

  // Read the model's assembly records of a case, one 192-bit record a line
  task automatic read_records(string name);
    string path = {build, "/", name, ".asm"};
    int count = 0;
    int fd;
    logic [AMV_ASM_COL_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "missing %s", path);
    while ($fscanf(fd, "%h", value) == 1) begin
      if ($isunknown(value)) $fatal(1, "%s: record %0d is not a number", path, count);
      if (count < 4 * AMV_VERTEX_MAX) model_records[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != 4 * grid_cols * grid_rows) begin
      $fatal(1, "%s holds %0d records, %0d expected", path, count, 4 * grid_cols * grid_rows);
    end
  endtask

  // Compare the slot with the model and the float64 solve of the same assembled words
  task automatic check_slot(string name);
    int total = 4 * grid_cols * WARP_ROWS;
    int mismatches = 0;
    int near = 0;
    int vertices = grid_cols * grid_rows;
    int listed = 0;

    read_words({build, "/", name, ".exp"}, total, expect_words);
    read_words({build, "/", name, ".ref"}, 4 * vertices, reference);
    for (int problem = 0; problem < 4; problem++) begin
      for (int column = 0; column < grid_cols; column++) begin
        for (int row = 0; row < WARP_ROWS; row++) begin
          automatic logic [31:0] got = memory.dram.read32(slot_word(warp_slot, problem, column, row));
          automatic logic [31:0] want = expect_words[(problem * grid_cols + column) * WARP_ROWS + row];
          if (row < grid_rows) begin
            automatic int k = column * grid_rows + row;
            automatic longint error = longint'($signed(got)) - longint'($signed(reference[problem * vertices + k]));
            if (error < 0) error = -error;
            if (error <= HALF_PIXEL) begin
              near++;
            end else if (listed < MISS_LIST) begin
              $display("  miss: problem %0d column %0d row %0d, warp %0.4f, float64 %0.4f", problem,
                       column, row, real'($signed(got)) / 4096.0,
                       real'($signed(reference[problem * vertices + k])) / 4096.0);
              listed++;
            end
            if (!exact) continue;
          end
          if (got !== want) begin
            if (mismatches < 10) begin
              $error("%s: problem %0d column %0d row %0d: got %08h, expected %08h", name, problem,
                     column, row, got, want);
            end
            mismatches++;
          end
        end
      end
    end
    errors += mismatches;
    $display("[%0d] %s: %0d slot words compared, %0d mismatches", cycle, name,
             exact ? total : total - 4 * vertices, mismatches);
    $display("[%0d] %s: %0d of %0d vertices (%0.3f%%) within 0.5 pixel of the float64 solve", cycle,
             name, near, 4 * vertices, 100.0 * near / (4 * vertices));
    if (near * 1000 < 999 * 4 * vertices) begin
      $error("%s: fewer than 99.9%% of vertices within 0.5 pixel (misses %0d, allowed %0d)", name,
             4 * vertices - near, 4 * vertices - (999 * 4 * vertices + 999) / 1000);
      errors++;
    end
  endtask

  // Rewrite one sample of the set being solved; the store must hold it off
  // until the set is no longer busy
  task automatic probe_busy_set();
    repeat (100) @(posedge clk);
    @(negedge clk);
    map_wr_valid <= 1'b1;
    map_wr_set <= first_map[52];
    map_wr_view <= first_map[48];
    map_wr_vertex <= first_map[46:32];
    map_wr_saliency <= first_map[31:16];
    map_wr_edge <= first_map[15:0];
    @(posedge clk);
    while (!map_wr_ready) @(posedge clk);
    if (solve_busy || bin_set_busy[first_map[52]]) begin
      $error("map sample taken into a set that a running solve reads");
      errors++;
    end
    $display("[%0d] map write to the busy set waited until the solve ended", cycle);
    @(negedge clk);
    map_wr_valid <= 1'b0;
  endtask

  // One complete solve of a case
  task automatic run_case(string name, bit probe = 1'b0);
    bit acked;
    int cycles_reported;
    load_case(name);
    pulse_start();
    fork
      if (probe) probe_busy_set();
      begin
        @(posedge clk iff solve_cycles_load);
        cycles_reported = solve_cycles;
      end
      wait_end(acked);
    join
    if (acked) begin
      $error("%s: abort acknowledged without a request", name);
      errors++;
    end
    $display("[%0d] %s: done after %0d cycles (counter %0d), failed %0d", cycle, name,
             end_cycle - start_cycle, cycles_reported, solve_failed);
    if (solve_failed !== 1'(expect_failed)) begin
      $error("%s: failed flag %0d, model says %0d", name, solve_failed, expect_failed);
      errors++;
    end
    if (cycles_reported < end_cycle - start_cycle - 2 || cycles_reported > end_cycle - start_cycle + 2) begin
      $error("%s: cycle counter %0d against %0d measured", name, cycles_reported, end_cycle - start_cycle);
      errors++;
    end
    if (!expect_failed) check_slot(name);
  endtask

  // One error response to a client fails the solve, which still runs to its end
  task automatic run_error(string name, logic [3:0] id, bit on_write);
    int saved = expect_failed;
    memory.dram.arm_error_id(id, on_write ? AMV_AXI_RESP_DECERR : AMV_AXI_RESP_SLVERR, !on_write,
                        on_write, 1);
    $display("[%0d] one error response armed for %s ID %0d", cycle, on_write ? "write" : "read", id);
    load_case(name);
    expect_failed = 1;
    pulse_start();
    begin
      bit acked;
      wait_end(acked);
      if (acked || !solve_failed) begin
        $error("%s: an error response to ID %0d did not fail the solve", name, id);
        errors++;
      end
    end
    $display("[%0d] %s: done with failed %0d after the error response", cycle, name, solve_failed);
    memory.dram.clear_errors();
    expect_failed = saved;
  endtask

  // True when none of the stage's clients has a burst open anywhere
  function automatic bit stage_quiet();
    if (memory.dram.outstanding() != 0) return 1'b0;
    if (memory.m_arvalid || memory.m_awvalid || memory.m_wvalid) return 1'b0;
    if (st_arvalid != 0 || st_awvalid != 0 || st_wvalid != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Abort with reads and writes in flight, then check that nothing is left open
  task automatic run_abort(string name, int delay);
    bit acked;
    int waited = 0;
    int done_before = done_count;
    load_case(name);
    pulse_start();
    repeat (delay) @(posedge clk);
    while (memory.dram.outstanding_reads() == 0 || memory.dram.outstanding_writes() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "no reads and writes in flight to abort");
    end
    $display("[%0d] abort requested with %0d reads and %0d writes outstanding", cycle,
             memory.dram.outstanding_reads(), memory.dram.outstanding_writes());
    @(negedge clk);
    solve_abort_req <= 1'b1;
    wait_end(acked);
    solve_abort_req <= 1'b0;
    if (!acked || done_count != done_before) begin
      $error("abort ended with a done pulse");
      errors++;
    end
    if (!stage_quiet()) begin
      $error("abort acknowledged with transactions open");
      errors++;
    end
    $display("[%0d] abort acknowledged, memory quiet", cycle);
    repeat (200) begin
      @(posedge clk);
      if (st_arvalid != 0 || st_awvalid != 0 || solve_busy) begin
        $error("stage not idle after the abort");
        errors++;
        break;
      end
    end
  endtask

  // Core reset in mid-solve, then a start of the next case in the first cycle
  // after it. The next case's maps use the other bin set and go in first.
  task automatic run_reset(string name, string next, int delay);
    bit acked;
    load_case(next);
    load_case(name);
    pulse_start();
    repeat (delay) @(posedge clk);
    #0.3;
    rst_n <= 1'b0;
    clear_inputs();
    $display("[%0d] reset asserted in mid-solve with %0d bursts open", cycle, memory.dram.outstanding());
    repeat (4) begin
      @(posedge clk);
      #0.1;
      if (st_arvalid != 0 || st_awvalid != 0 || st_wvalid != 0 || map_wr_ready || solve_done
          || solve_busy) begin
        $error("stage offers or takes a transfer in reset");
        errors++;
      end
    end
    load_case(next, 1'b0);
    @(negedge clk);
    rst_n <= 1'b1;
    solve_warp_slot <= 2'(warp_slot);
    solve_prev_slot <= 2'(prev_slot);
    solve_prev_valid <= 1'(prev_valid);
    solve_start <= 1'b1;
    bin_set_busy <= 2'b01 << bin_set;
    start_cycle = cycle + 1;
    @(negedge clk);
    solve_start <= 1'b0;
    wait_end(acked);
    $display("[%0d] %s after the reset: done after %0d cycles, failed %0d", cycle, next,
             end_cycle - start_cycle, solve_failed);
    if (acked || solve_failed) begin
      $error("%s after the reset did not complete", next);
      errors++;
    end
    check_slot(next);
  endtask

  // Full-size measurement at the four-point cap
  task automatic run_full();
    bit acked;
    int cycles_reported;
    int per_core;
    memory_measure();
    map_percent = 100;
    load_case("full");
    per_core = 2 * grid_cols * grid_rows;
    read_records("full");
    records_seen = '{default: 0};
    check_records = 1'b1;
    pulse_start();
    fork
      begin
        @(posedge clk iff solve_cycles_load);
        cycles_reported = solve_cycles;
      end
      wait_end(acked);
    join
    $display("[%0d] full: four solves at %0dx%0d (band %0d) took %0d cycles from the start to the last warp response, target %0d",
             cycle, grid_cols, grid_rows, grid_rows + 1, cycles_reported, TARGET_CYCLES);
    if (acked || solve_failed) begin
      $error("full-size solve did not complete");
      errors++;
    end
    check_records = 1'b0;
    $display("[%0d] full: %0d and %0d assembly records from the cores, %0d unlike the model", cycle,
             records_seen[0], records_seen[1], record_mismatches);
    if (records_seen[0] != per_core || records_seen[1] != per_core) begin
      $error("full-size assembly: %0d records per core expected", per_core);
      errors++;
    end
    errors += record_mismatches;
    check_slot("full");
    if (cycles_reported > TARGET_CYCLES) begin
      $error("full-size solve misses the target");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build)) build = "build/unit/solve_stage";
    $display("tb_solve_stage: vectors from %s", build);
    #0.1 rst_n <= 1'b0;
    clear_inputs();
    memory_random();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    load_program();

    if ($test$plusargs("full")) begin
      run_full();
    end else begin
      run_case("grid", 1'b1);
      run_case("small");
      run_case("empty");
      run_case("pivot");
      run_error("small", AMV_RID_FEED_BINS, 1'b0);
      run_error("small", AMV_RID_SOLVER1, 1'b0);
      run_error("small", AMV_WID_WARP0, 1'b1);

      // Abort in mid-traffic, then a clean solve
      run_abort("grid", 3000);
      run_case("after");
      run_abort("small", 20);
      run_case("small");

      // Reset in mid-solve, then an immediate start
      run_reset("grid", "small", 20000);
      run_case("grid");
    end

    repeat (50) @(posedge clk);
    memory.dram.check_idle();
    memory.dram.report();
    if (errors != 0 || memory.dram.error_count != 0) begin
      $fatal(1, "TEST FAILED: %0d errors, %0d memory protocol errors", errors, memory.dram.error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Compare every record that a core hands its engine with the model's record of that vertex.
  // Core c assembles problems 2c and 2c + 1 in turn, each in vertex order.
  always @(posedge clk) begin
    if (rst_n && check_records) begin
      for (int core = 0; core < CORES; core++) begin
        if (u_dut.col_valid[core] && u_dut.col_ready[core]) begin
          automatic int vertices = grid_cols * grid_rows;
          automatic int index = records_seen[core];
          automatic logic [AMV_ASM_COL_W-1:0] got;
          got = u_dut.col_data[core*AMV_ASM_COL_W+:AMV_ASM_COL_W];
          if (index >= 2 * vertices) begin
            $error("core %0d: record %0d past the end of its two problems", core, index);
            record_mismatches++;
          end else if (got !== model_records[2*core*vertices+index]) begin
            if (record_mismatches < 10) begin
              $error("core %0d: problem %0d vertex %0d: record %h, model %h", core,
                     2 * core + index / vertices, index % vertices, got,
                     model_records[2*core*vertices+index]);
            end
            record_mismatches++;
          end
          records_seen[core]++;
        end
      end
    end
  end

endmodule
