// Solver memory manager unit test

`timescale 1ns / 1ps

module tb_solver_mem;

  localparam int ENGINES = 2;
  localparam int WRITERS = 4;
  localparam int RD_CLIENTS = 7;
  localparam int WR_CLIENTS = 7;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int LEN_W = 8;
  localparam int ID_W = 4;
  localparam int RECORD_BEATS = 14;
  localparam int WARP_ROWS = 112;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int PHASE_CYCLES = 400_000;
  localparam logic [39:0] SCRATCH = 40'h12_3450_0000;
  localparam logic [39:0] LY_OFFSET = 40'h30_0000;
  localparam logic [39:0] LY_BLOCK = 40'h8D_C000;
  localparam logic [39:0] WARP_OFFSET = 40'h270_0000;
  localparam logic [39:0] WARP_SLOT = 40'h5_4000;
  localparam logic [39:0] WARP_PROBLEM = 40'h1_5000;
  localparam logic [39:0] OTHER_BASE = 40'hA0_0000_0000;
  localparam logic [31:0] PAD_MARK = 32'hDEAD_BEEF;

  typedef logic [DATA_W-1:0] beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  always #0.8335 clk = ~clk;

  // Solver memory manager ports
  logic [27:0] scratch_page;
  logic [1:0] warp_slot;
  logic [6:0] grid_rows;
  logic [7:0] grid_cols;
  logic [14:0] grid_vertices;
  logic solve_start;
  logic abort_req;
  logic abort_ack;
  logic warp_done;
  logic [ENGINES-1:0] read_error;
  logic [WRITERS-1:0] write_error;
  logic [ENGINES-1:0] factor_start_valid;
  logic [ENGINES-1:0] factor_start_ready;
  logic [ENGINES-1:0] factor_start_buffer;
  logic [ENGINES-1:0] back_start_valid;
  logic [ENGINES-1:0] back_start_ready;
  logic [ENGINES-1:0] back_start_buffer;
  logic [2*ENGINES-1:0] ly_writing;
  logic [2*ENGINES-1:0] ly_reading;
  logic [ENGINES-1:0] rec_in_valid;
  logic [ENGINES-1:0] rec_in_ready;
  logic [ENGINES*DATA_W-1:0] rec_in_data;
  logic [ENGINES-1:0] rec_out_valid;
  logic [ENGINES-1:0] rec_out_ready;
  logic [ENGINES*DATA_W-1:0] rec_out_data;
  logic [ENGINES-1:0] rec_out_last;
  logic [ENGINES-1:0] warp_valid;
  logic [ENGINES-1:0] warp_ready;
  logic [ENGINES*32-1:0] warp_data;
  logic [ENGINES-1:0] sm_arvalid;
  logic [ENGINES-1:0] sm_arready;
  logic [ENGINES*ADDR_W-1:0] sm_araddr;
  logic [ENGINES*LEN_W-1:0] sm_arlen;
  logic [WRITERS-1:0] sm_awvalid;
  logic [WRITERS-1:0] sm_awready;
  logic [WRITERS*ADDR_W-1:0] sm_awaddr;
  logic [WRITERS*LEN_W-1:0] sm_awlen;
  logic [WRITERS-1:0] sm_wvalid;
  logic [WRITERS-1:0] sm_wready;
  logic [WRITERS*DATA_W-1:0] sm_wdata;
  logic [WRITERS*STRB_W-1:0] sm_wstrb;

  // Arbiter client sides
  logic [RD_CLIENTS-1:0] rd_arvalid;
  logic [RD_CLIENTS-1:0] rd_arready;
  logic [RD_CLIENTS*ADDR_W-1:0] rd_araddr;
  logic [RD_CLIENTS*LEN_W-1:0] rd_arlen;
  logic [RD_CLIENTS-1:0] rd_rvalid;
  logic [DATA_W-1:0] rd_rdata;
  logic [1:0] rd_rresp;
  logic rd_rlast;
  logic rd_illegal;
  logic [WR_CLIENTS-1:0] wr_awvalid;
  logic [WR_CLIENTS-1:0] wr_awready;
  logic [WR_CLIENTS*ADDR_W-1:0] wr_awaddr;
  logic [WR_CLIENTS*LEN_W-1:0] wr_awlen;
  logic [WR_CLIENTS-1:0] wr_wvalid;
  logic [WR_CLIENTS-1:0] wr_wready;
  logic [WR_CLIENTS*DATA_W-1:0] wr_wdata;
  logic [WR_CLIENTS*STRB_W-1:0] wr_wstrb;
  logic [WR_CLIENTS-1:0] wr_bvalid;
  logic [1:0] wr_bresp;
  logic wr_illegal;

  // Drivers, one per engine
  logic factor_valid_q[ENGINES];
  logic factor_buffer_q[ENGINES];
  logic back_valid_q[ENGINES];
  logic back_buffer_q[ENGINES];
  logic rec_valid_q[ENGINES];
  beat_t rec_data_q[ENGINES];
  logic out_ready_q[ENGINES];
  logic warp_valid_q[ENGINES];
  logic [31:0] warp_data_q[ENGINES];

  // Background clients of higher priority
  logic bg_arvalid;
  logic [ADDR_W-1:0] bg_araddr;
  logic [LEN_W-1:0] bg_arlen;
  logic bg_awvalid;
  logic [ADDR_W-1:0] bg_awaddr;
  logic [LEN_W-1:0] bg_awlen;
  int bg_owed;
  int bg_read_percent = 0;
  int bg_write_percent = 0;

  // Test state
  int cycle = 0;
  int phase_start = 0;
  int errors = 0;
  int rec_in_percent = 80;
  int out_ready_percent = 70;
  int warp_percent = 60;
  int warp_done_count = 0;
  int accept_wait[ENGINES];
  int first_accept_wait = -1;
  int warp_words_left = 0;
  beat_t buffer_data[ENGINES][2][$];
  logic [31:0] warp_expect[4][$];
  int read_beats[ENGINES];
  int read_first[ENGINES];
  int read_last[ENGINES];
  int grid_r;
  int grid_c;
  int slot;

  assign scratch_page = SCRATCH[39:12];
  assign grid_rows = 7'(grid_r);
  assign grid_cols = 8'(grid_c);
  assign grid_vertices = 15'(grid_r * grid_c);
  assign warp_slot = 2'(slot);

  for (genvar e = 0; e < ENGINES; e++) begin : g_drive
    assign factor_start_valid[e] = factor_valid_q[e];
    assign factor_start_buffer[e] = factor_buffer_q[e];
    assign back_start_valid[e] = back_valid_q[e];
    assign back_start_buffer[e] = back_buffer_q[e];
    assign rec_in_valid[e] = rec_valid_q[e];
    assign rec_in_data[e*DATA_W+:DATA_W] = rec_data_q[e];
    assign rec_out_ready[e] = out_ready_q[e];
    assign warp_valid[e] = warp_valid_q[e];
    assign warp_data[e*32+:32] = warp_data_q[e];
  end

  amv_solver_mem u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .scratch_page       (scratch_page),
      .warp_slot          (warp_slot),
      .grid_rows          (grid_rows),
      .grid_cols          (grid_cols),
      .grid_vertices      (grid_vertices),
      .solve_start        (solve_start),
      .abort_req          (abort_req),
      .abort_ack          (abort_ack),
      .warp_done          (warp_done),
      .read_error         (read_error),
      .write_error        (write_error),
      .factor_start_valid (factor_start_valid),
      .factor_start_ready (factor_start_ready),
      .factor_start_buffer(factor_start_buffer),
      .back_start_valid   (back_start_valid),
      .back_start_ready   (back_start_ready),
      .back_start_buffer  (back_start_buffer),
      .ly_writing         (ly_writing),
      .ly_reading         (ly_reading),
      .rec_in_valid       (rec_in_valid),
      .rec_in_ready       (rec_in_ready),
      .rec_in_data        (rec_in_data),
      .rec_out_valid      (rec_out_valid),
      .rec_out_ready      (rec_out_ready),
      .rec_out_data       (rec_out_data),
      .rec_out_last       (rec_out_last),
      .warp_valid         (warp_valid),
      .warp_ready         (warp_ready),
      .warp_data          (warp_data),
      .cl_arvalid         (sm_arvalid),
      .cl_arready         (sm_arready),
      .cl_araddr          (sm_araddr),
      .cl_arlen           (sm_arlen),
      .cl_rvalid          (rd_rvalid[3:2]),
      .cl_rdata           (rd_rdata),
      .cl_rresp           (rd_rresp),
      .cl_rlast           (rd_rlast),
      .cl_awvalid         (sm_awvalid),
      .cl_awready         (sm_awready),
      .cl_awaddr          (sm_awaddr),
      .cl_awlen           (sm_awlen),
      .cl_wvalid          (sm_wvalid),
      .cl_wready          (sm_wready),
      .cl_wdata           (sm_wdata),
      .cl_wstrb           (sm_wstrb),
      .cl_bvalid          (wr_bvalid[4:1]),
      .cl_bresp           (wr_bresp)
  );

  // Client slots: background 0, solver reads 2 and 3, solver and warp writes 1 to 4
  assign rd_arvalid = {3'b000, sm_arvalid, 1'b0, bg_arvalid};
  assign rd_araddr  = {{(3 * ADDR_W) {1'b0}}, sm_araddr, {ADDR_W{1'b0}}, bg_araddr};
  assign rd_arlen   = {{(3 * LEN_W) {1'b0}}, sm_arlen, {LEN_W{1'b0}}, bg_arlen};
  assign sm_arready = rd_arready[3:2];
  assign wr_awvalid = {2'b00, sm_awvalid, bg_awvalid};
  assign wr_awaddr  = {{(2 * ADDR_W) {1'b0}}, sm_awaddr, bg_awaddr};
  assign wr_awlen   = {{(2 * LEN_W) {1'b0}}, sm_awlen, bg_awlen};
  assign wr_wvalid  = {2'b00, sm_wvalid, bg_owed > 0};
  assign wr_wdata   = {{(2 * DATA_W) {1'b0}}, sm_wdata, {8{cycle}}};
  assign wr_wstrb   = {{(2 * STRB_W) {1'b0}}, sm_wstrb, {STRB_W{1'b1}}};
  assign sm_awready = wr_awready[4:1];
  assign sm_wready  = wr_wready[4:1];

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
      .rd_illegal_valid  (rd_illegal),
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
      .wr_illegal_valid  (wr_illegal),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int w = 0; w < DATA_W / 32; w++) beat[w*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [39:0] warp_base(int slot_number, int problem);
    return SCRATCH + WARP_OFFSET + WARP_SLOT * slot_number + WARP_PROBLEM * problem;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Background reads and writes of higher priority, outside the scratch area
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_arvalid <= 1'b0;
      bg_araddr <= OTHER_BASE;
      bg_arlen <= '0;
      bg_awvalid <= 1'b0;
      bg_awaddr <= OTHER_BASE;
      bg_awlen <= '0;
      bg_owed <= 0;
    end else begin
      automatic int owed = bg_owed;
      if (bg_arvalid && rd_arready[0]) bg_arvalid <= 1'b0;
      if (!bg_arvalid && chance(bg_read_percent)) begin
        bg_arvalid <= 1'b1;
        bg_araddr  <= OTHER_BASE + {$urandom_range(4095), 12'h000};
        bg_arlen   <= 8'($urandom_range(15));
      end
      if (bg_awvalid && wr_awready[0]) begin
        bg_awvalid <= 1'b0;
        owed += int'(bg_awlen) + 1;
      end
      if (!bg_awvalid && chance(bg_write_percent)) begin
        bg_awvalid <= 1'b1;
        bg_awaddr  <= OTHER_BASE + {$urandom_range(4095), 12'h000};
        bg_awlen   <= 8'($urandom_range(15));
      end
      if (bg_owed > 0 && wr_wready[0]) owed--;
      bg_owed <= owed;
    end
  end

  // Monitors: slot completions and read rate per engine
  always @(posedge clk) begin
    if (rst_n && warp_done) begin
      warp_done_count++;
      if (warp_words_left != 0 || !warp_quiet()) begin
        $error("warp slot complete with %0d warp words to come or warp writes open",
               warp_words_left);
        errors++;
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (rst_n && sm_arvalid[e] && sm_arready[e] && read_first[e] < 0) read_first[e] = cycle;
      if (rst_n && rd_rvalid[2+e]) begin
        read_beats[e]++;
        read_last[e] = cycle;
      end
    end
    if (rst_n && (read_error != 0 || write_error != 0)) begin
      $error("unexpected error response: read %b write %b", read_error, write_error);
      errors++;
    end
    if (rst_n && (rd_illegal || wr_illegal)) begin
      $error("arbiter reported an illegal request: read %b write %b", rd_illegal, wr_illegal);
      errors++;
    end
  end

  task automatic clear_drivers();
    for (int e = 0; e < ENGINES; e++) begin
      factor_valid_q[e] <= 1'b0;
      factor_buffer_q[e] <= 1'b0;
      back_valid_q[e] <= 1'b0;
      back_buffer_q[e] <= 1'b0;
      rec_valid_q[e] <= 1'b0;
      rec_data_q[e] <= '0;
      out_ready_q[e] <= 1'b0;
      warp_valid_q[e] <= 1'b0;
      warp_data_q[e] <= '0;
    end
    solve_start <= 1'b0;
    abort_req   <= 1'b0;
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    clear_drivers();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic pulse_solve_start();
    solve_start <= 1'b1;
    @(posedge clk);
    solve_start <= 1'b0;
  endtask

  // Factorization: handshake, then the engine's record stream
  task automatic factorize(int e, int buffer, int vertices);
    factor_valid_q[e]  <= 1'b1;
    factor_buffer_q[e] <= buffer[0];
    accept_wait[e] = 0;
    do begin
      @(posedge clk);
      accept_wait[e]++;
    end while (!factor_start_ready[e]);
    factor_valid_q[e] <= 1'b0;
    if (first_accept_wait < 0) first_accept_wait = accept_wait[e];
    if (ly_reading[2*e+buffer]) begin
      $error("engine %0d factorization into buffer %0d accepted while it is read", e, buffer);
      errors++;
    end
    stream_records(e, buffer, vertices);
  endtask

  task automatic stream_records(int e, int buffer, int vertices);
    beat_t data[$];
    for (int k = 0; k < RECORD_BEATS * vertices; k++) data.push_back(random_beat());
    buffer_data[e][buffer] = data;
    for (int k = 0; k < data.size(); k++) begin
      while (!chance(
          rec_in_percent
      )) begin
        rec_valid_q[e] <= 1'b0;
        @(posedge clk);
      end
      rec_valid_q[e] <= 1'b1;
      rec_data_q[e]  <= data[k];
      do @(posedge clk); while (!rec_in_ready[e]);
    end
    rec_valid_q[e] <= 1'b0;
  endtask

  // Backward substitution: records in reverse order, warp words last vertex first
  task automatic back_substitute(int e, int buffer, int rows, int cols);
    back_valid_q[e]  <= 1'b1;
    back_buffer_q[e] <= buffer[0];
    do @(posedge clk); while (!back_start_ready[e]);
    back_valid_q[e] <= 1'b0;
    serve_problem(e, buffer, rows, cols);
  endtask

  task automatic serve_problem(int e, int buffer, int rows, int cols);
    beat_t expect_data[$];
    int problem;
    int vertices;
    vertices = rows * cols;
    problem = 2 * e + buffer;
    expect_data = buffer_data[e][buffer];
    warp_expect[problem] = {};
    for (int v = 0; v < vertices; v++) warp_expect[problem].push_back($urandom);
    if (expect_data.size() != RECORD_BEATS * vertices) begin
      $error("engine %0d buffer %0d holds %0d beats, expected %0d", e, buffer, expect_data.size(),
             RECORD_BEATS * vertices);
      errors++;
    end
    fork
      begin : records
        int mismatches = 0;
        int taken = 0;
        while (taken < RECORD_BEATS * vertices) begin
          out_ready_q[e] <= chance(out_ready_percent);
          @(posedge clk);
          if (rec_out_valid[e] && out_ready_q[e]) begin
            automatic int column = vertices - 1 - taken / RECORD_BEATS;
            automatic int beat = taken % RECORD_BEATS;
            automatic beat_t expected = expect_data[RECORD_BEATS*column+beat];
            if (rec_out_data[e*DATA_W+:DATA_W] !== expected ||
                rec_out_last[e] !== (beat == RECORD_BEATS - 1)) begin
              if (mismatches < 5) begin
                $error("engine %0d buffer %0d column %0d beat %0d: got %h last %b, expected %h", e,
                       buffer, column, beat, rec_out_data[e*DATA_W+:DATA_W], rec_out_last[e],
                       expected);
              end
              mismatches++;
            end
            taken++;
          end
        end
        out_ready_q[e] <= 1'b0;
        errors += mismatches;
      end
      begin : warp_words
        for (int v = vertices - 1; v >= 0; v--) begin
          while (!chance(
              warp_percent
          )) begin
            warp_valid_q[e] <= 1'b0;
            @(posedge clk);
          end
          warp_valid_q[e] <= 1'b1;
          warp_data_q[e]  <= warp_expect[problem][v];
          do @(posedge clk); while (!warp_ready[e]);
          warp_words_left--;
        end
        warp_valid_q[e] <= 1'b0;
      end
    join
  endtask

  // One engine's two problems; with refuse set the second goes into the buffer being read
  task automatic engine_solve(int e, bit refuse);
    int vertices;
    vertices = grid_r * grid_c;
    factorize(e, 0, vertices);
    fork
      back_substitute(e, 0, grid_r, grid_c);
      begin
        if (refuse) begin
          wait (ly_reading[2*e]);
          factorize(e, 0, vertices);
          $display("[%0d] engine %0d: factorization into the buffer being read waited %0d cycles",
                   cycle, e, accept_wait[e]);
          if (accept_wait[e] < 2) begin
            $error("engine %0d: factorization into a buffer being read was not refused", e);
            errors++;
          end
        end else begin
          factorize(e, 1, vertices);
        end
      end
    join
    back_substitute(e, refuse ? 0 : 1, grid_r, grid_c);
  endtask

  // Requests raised again in the cycle after each handshake, which must wait
  // until the previous problem has finished
  task automatic engine_back_to_back(int e);
    int vertices;
    bit first_done;
    vertices   = grid_r * grid_c;
    first_done = 1'b0;
    factor_valid_q[e]  <= 1'b1;
    factor_buffer_q[e] <= 1'b0;
    do @(posedge clk); while (!factor_start_ready[e]);
    factor_buffer_q[e] <= 1'b1;
    fork
      begin
        stream_records(e, 0, vertices);
        first_done = 1'b1;
      end
      begin
        do @(posedge clk); while (!factor_start_ready[e]);
        factor_valid_q[e] <= 1'b0;
        if (!first_done || write_open_at_memory(e)) begin
          $error("engine %0d second factorization taken before the first was written", e);
          errors++;
        end
      end
    join
    stream_records(e, 1, vertices);
    first_done = 1'b0;
    back_valid_q[e]  <= 1'b1;
    back_buffer_q[e] <= 1'b0;
    do @(posedge clk); while (!back_start_ready[e]);
    back_buffer_q[e] <= 1'b1;
    fork
      begin
        serve_problem(e, 0, grid_r, grid_c);
        first_done = 1'b1;
      end
      begin
        do @(posedge clk); while (!back_start_ready[e]);
        back_valid_q[e] <= 1'b0;
        if (!first_done) begin
          $error("engine %0d second read taken before the first was delivered", e);
          errors++;
        end
      end
    join
    serve_problem(e, 1, grid_r, grid_c);
  endtask

  function automatic bit write_open_at_memory(int e);
    foreach (memory.dram.aw_queue[i]) if (memory.dram.aw_queue[i].id == 1 + e) return 1'b1;
    foreach (memory.dram.b_queue[i]) if (memory.dram.b_queue[i].id == 1 + e) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_back_to_back(int rows, int cols, int slot_number);
    int done_before;
    grid_r = rows;
    grid_c = cols;
    slot   = slot_number;
    mark_slot();
    done_before = warp_done_count;
    warp_words_left = 4 * rows * cols;
    pulse_solve_start();
    fork
      engine_back_to_back(0);
      engine_back_to_back(1);
    join
    wait_warp_done(done_before);
    check_warps(4'b1111);
    $display("[%0d] solve %0dx%0d with back-to-back requests done, %0d errors so far", cycle, cols,
             rows, errors);
  endtask

  // Mark the padding rows of the slot so that stray writes show
  task automatic mark_slot();
    for (int q = 0; q < 4; q++) begin
      for (int c = 0; c < grid_c; c++) begin
        for (int k = 0; k < WARP_ROWS / 8; k++) begin
          memory.dram.write_word(warp_base(slot, q) + 448 * c + 32 * k, {8{PAD_MARK}});
        end
      end
    end
  endtask

  task automatic check_warps(bit [3:0] problems);
    int mismatches = 0;
    for (int q = 0; q < 4; q++) begin
      if (!problems[q]) continue;
      for (int c = 0; c < grid_c; c++) begin
        for (int r = 0; r < WARP_ROWS; r++) begin
          automatic logic [39:0] addr = warp_base(slot, q) + 4 * (WARP_ROWS * c + r);
          automatic logic [31:0] expected = r < grid_r ? warp_expect[q][c*grid_r+r] : PAD_MARK;
          automatic logic [31:0] got = memory.dram.read32(addr);
          if (got !== expected) begin
            if (mismatches < 5) begin
              $error("warp slot %0d problem %0d column %0d row %0d at 0x%h: got %h, expected %h",
                     slot, q, c, r, addr, got, expected);
            end
            mismatches++;
          end
        end
      end
    end
    errors += mismatches;
  endtask

  task automatic wait_warp_done(int done_before);
    int waited = 0;
    while (warp_done_count == done_before) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_CYCLES) $fatal(1, "no warp-slot completion after %0d cycles", waited);
    end
  endtask

  // A full solve of four problems, checked at the end
  task automatic run_solve(int rows, int cols, int slot_number, bit refuse);
    int done_before;
    grid_r = rows;
    grid_c = cols;
    slot   = slot_number;
    mark_slot();
    done_before = warp_done_count;
    warp_words_left = 4 * rows * cols;
    phase_start = cycle;
    fork
      pulse_solve_start();
      engine_solve(0, refuse);
      engine_solve(1, 1'b0);
    join
    wait_warp_done(done_before);
    repeat (20) @(posedge clk);
    if (warp_done_count != done_before + 1) begin
      $error("%0d warp-slot completions for one solve", warp_done_count - done_before);
      errors++;
    end
    check_warps(refuse ? 4'b1101 : 4'b1111);
    $display("[%0d] solve %0dx%0d into slot %0d%s done in %0d cycles, %0d errors so far", cycle,
             cols, rows, slot_number, refuse ? " with a refused start" : "", cycle - phase_start,
             errors);
  endtask

  // Abort in mid-traffic and check that everything drains
  task automatic run_abort(int rows, int cols, bit during_reads);
    int waited = 0;
    int done_before = warp_done_count;
    grid_r = rows;
    grid_c = cols;
    slot   = 2;
    pulse_solve_start();
    fork
      begin : traffic
        fork
          engine_solve(0, 1'b0);
          engine_solve(1, 1'b0);
        join
      end
      begin : trigger
        if (during_reads) begin
          wait (ly_reading != 0);
          while (solver_reads_open() < 3) @(posedge clk);
        end else begin
          wait (ly_writing != 0);
          repeat ($urandom_range(300, 50)) @(posedge clk);
        end
        abort_req <= 1'b1;
        $display(
            "[%0d] abort requested, %0d solver reads and %0d writes of all clients open at the memory",
            cycle, solver_reads_open(), memory.dram.outstanding_writes());
      end
    join_any
    while (!abort_ack) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_CYCLES) $fatal(1, "abort not acknowledged after %0d cycles", waited);
    end
    disable fork;
    clear_drivers();
    if (!solver_quiet()) begin
      $error("abort acknowledged with solver transactions open at the memory");
      errors++;
    end
    $display("[%0d] abort acknowledged after %0d cycles%s", cycle, waited,
             during_reads ? " (reads in flight)" : " (writes in flight)");
    repeat (20) @(posedge clk);
    if (warp_done_count != done_before) begin
      $error("warp slot completed by an aborted solve");
      errors++;
    end
  endtask

  // True when no warp write is open at the arbiter or the memory
  function automatic bit warp_quiet();
    if (memory.m_awvalid && memory.m_awid inside {[3 : 4]}) return 1'b0;
    foreach (memory.dram.aw_queue[i]) if (memory.dram.aw_queue[i].id inside {[3 : 4]}) return 1'b0;
    foreach (memory.dram.b_queue[i]) if (memory.dram.b_queue[i].id inside {[3 : 4]}) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int solver_reads_open();
    int count = 0;
    foreach (memory.dram.r_queue[i]) if (memory.dram.r_queue[i].id inside {[2 : 3]}) count++;
    return count;
  endfunction

  // True when no solver burst is open at the arbiters or the memory
  function automatic bit solver_quiet();
    if (memory.m_arvalid && memory.m_arid inside {[2 : 3]}) return 1'b0;
    if (memory.m_awvalid && memory.m_awid inside {[1 : 4]}) return 1'b0;
    foreach (memory.dram.r_queue[i]) if (memory.dram.r_queue[i].id inside {[2 : 3]}) return 1'b0;
    foreach (memory.dram.aw_queue[i]) if (memory.dram.aw_queue[i].id inside {[1 : 4]}) return 1'b0;
    foreach (memory.dram.b_queue[i]) if (memory.dram.b_queue[i].id inside {[1 : 4]}) return 1'b0;
    return 1'b1;
  endfunction

  // Reset in mid-traffic, then a request in the first cycle after the reset
  task automatic run_reset(int rows, int cols);
    grid_r = rows;
    grid_c = cols;
    slot   = 1;
    pulse_solve_start();
    fork
      begin
        fork
          engine_solve(0, 1'b0);
          engine_solve(1, 1'b0);
        join
      end
      begin
        wait (ly_reading[0]);
        repeat ($urandom_range(200, 20)) @(posedge clk);
      end
    join_any
    disable fork;
    #0.3;
    rst_n <= 1'b0;
    clear_drivers();
    $display("[%0d] reset asserted in mid-traffic", cycle);
    repeat (4) @(posedge clk);
    if (factor_start_ready != 0 || back_start_ready != 0 || rec_in_ready != 0 ||
        warp_ready != 0 || rec_out_valid != 0 || sm_arvalid != 0 || sm_awvalid != 0) begin
      $error("solver memory manager takes or offers a transfer in reset");
      errors++;
    end
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Read rate against a slow memory with the back-substitution side always ready
  task automatic run_rate(int rows, int cols, bit both);
    int saved_rec = rec_in_percent;
    int saved_out = out_ready_percent;
    grid_r = rows;
    grid_c = cols;
    slot = 0;
    rec_in_percent = 100;
    out_ready_percent = 100;
    bg_read_percent = 0;
    bg_write_percent = 0;
    memory.dram.ar_ready_percent = 100;
    memory.dram.r_valid_percent = 100;
    memory.dram.read_latency_min = 100;
    memory.dram.read_latency_max = 160;
    memory.dram.aw_ready_percent = 100;
    memory.dram.w_ready_percent = 100;
    memory.dram.write_latency_min = 20;
    memory.dram.write_latency_max = 60;
    fork
      factorize(0, 0, rows * cols);
      if (both) factorize(1, 0, rows * cols);
    join
    for (int e = 0; e < ENGINES; e++) begin
      read_beats[e] = 0;
      read_first[e] = -1;
      read_last[e]  = 0;
    end
    fork
      back_substitute(0, 0, rows, cols);
      if (both) back_substitute(1, 0, rows, cols);
    join
    for (int e = 0; e < (both ? 2 : 1); e++) begin
      automatic real rate = real'(read_beats[e]) / real'(read_last[e] - read_first[e] + 1);
      $display("[%0d] read rate, engine %0d%s: %0d beats in %0d cycles, %0.3f beats per cycle",
               cycle, e, both ? " with both engines reading" : " alone", read_beats[e],
               read_last[e] - read_first[e] + 1, rate);
      if (!both && rate < 0.5) begin
        $error("engine %0d reads %0.3f beats per cycle, below 0.5", e, rate);
        errors++;
      end
    end
    rec_in_percent = saved_rec;
    out_ready_percent = saved_out;
  endtask

  task automatic default_memory();
    memory.dram.aw_ready_percent = 70;
    memory.dram.w_ready_percent = 70;
    memory.dram.ar_ready_percent = 70;
    memory.dram.r_valid_percent = 80;
    memory.dram.read_latency_min = 4;
    memory.dram.read_latency_max = 40;
    memory.dram.write_latency_min = 2;
    memory.dram.write_latency_max = 200;
    bg_read_percent = 3;
    bg_write_percent = 3;
  endtask

  initial begin
    for (int e = 0; e < ENGINES; e++) begin
      read_first[e] = -1;
      read_beats[e] = 0;
      read_last[e]  = 0;
    end
    grid_r = 2;
    grid_c = 2;
    slot   = 0;
    clear_drivers();
    default_memory();
    reset_all();
    repeat (3) @(posedge clk);

    $display("[%0d] phase 1: solves with random latency, backpressure and late responses", cycle);
    run_solve(5, 7, 0, 1'b0);
    run_solve(16, 9, 1, 1'b0);
    run_solve(13, 19, 2, 1'b0);
    run_solve(8, 12, 0, 1'b0);
    out_ready_percent = 10;
    run_solve(10, 9, 1, 1'b0);
    out_ready_percent = 70;

    $display("[%0d] phase 2: factorization into a buffer still being read", cycle);
    run_solve(11, 10, 1, 1'b1);

    run_back_to_back(6, 5, 0);

    $display("[%0d] phase 3: abort with writes and with reads in flight", cycle);
    run_abort(12, 14, 1'b0);
    run_abort(12, 14, 1'b1);
    run_solve(9, 11, 2, 1'b0);

    $display("[%0d] phase 4: reset in mid-traffic", cycle);
    run_reset(10, 12);
    first_accept_wait = -1;
    warp_done_count   = 0;
    run_solve(7, 9, 1, 1'b0);
    $display(
        "[%0d] first factorization after the reset, presented in the first cycle, accepted after %0d edges",
        cycle, first_accept_wait);

    $display("[%0d] phase 5: read rate against a slow memory", cycle);
    run_rate(108, 12, 1'b0);
    run_rate(108, 12, 1'b1);
    default_memory();
    bg_read_percent  = 0;
    bg_write_percent = 0;

    repeat (2000) @(posedge clk);
    memory.dram.check_idle();
    memory.dram.report();
    if (errors != 0 || memory.dram.error_count != 0) begin
      $fatal(1, "TEST FAILED: %0d errors, %0d memory protocol errors", errors, memory.dram.error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
