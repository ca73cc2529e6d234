// Assembly core unit test
module tb_asm_core;

  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer MAX_WORDS = 8192;
  localparam integer MAX_RECORDS = 512;
  localparam integer CAP_MAX_CYCLES = 111;

  reg          clk;
  reg          rst_n = 1'b1;
  reg          asm_start;
  reg  [  6:0] asm_grid_rows;
  wire         asm_busy;
  wire         asm_done;
  wire         asm_overflow;
  reg          prog_wr_en;
  reg  [  7:0] prog_wr_addr;
  reg  [ 63:0] prog_wr_data;
  reg          cfg_valid;
  wire         cfg_ready;
  reg  [ 31:0] cfg_data;
  reg          data_valid;
  wire         data_ready;
  reg  [ 34:0] data_data;
  wire         col_valid;
  reg          col_ready;
  wire [191:0] col_data;

  reg  [ 63:0] program_words [0:255];
  reg  [ 31:0] cfg_words     [0:15];
  reg  [ 34:0] data_words    [0:MAX_WORDS-1];
  reg  [191:0] exp_records   [0:MAX_RECORDS-1];
  integer      case_rows;
  integer      cfg_count;
  integer      data_count;
  integer      exp_count;
  integer      exp_overflow;

  string       build_dir;
  integer      cycle;
  integer      errors;
  integer      received;
  integer      first_record_cycle;
  integer      last_record_cycle;
  integer      backpressure;
  integer      gaps;
  integer      stop_after;
  bit          feeding;

  amv_asm_core dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .asm_start    (asm_start),
      .asm_grid_rows(asm_grid_rows),
      .asm_busy     (asm_busy),
      .asm_done     (asm_done),
      .asm_overflow (asm_overflow),
      .prog_wr_en   (prog_wr_en),
      .prog_wr_addr (prog_wr_addr),
      .prog_wr_data (prog_wr_data),
      .cfg_valid    (cfg_valid),
      .cfg_ready    (cfg_ready),
      .cfg_data     (cfg_data),
      .data_valid   (data_valid),
      .data_ready   (data_ready),
      .data_data    (data_data),
      .col_valid    (col_valid),
      .col_ready    (col_ready),
      .col_data     (col_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // Check records as they leave, under random backpressure
  always @(posedge clk) begin
    col_ready <= ($urandom_range(0, 99) >= backpressure);
    if (rst_n && col_valid && col_ready) begin
      if (received >= exp_count) begin
        $error("record %0d beyond the %0d expected", received, exp_count);
        errors = errors + 1;
      end else if (col_data !== exp_records[received]) begin
        $error("record %0d: got %h expected %h", received, col_data, exp_records[received]);
        errors = errors + 1;
      end
      if (received == 0) first_record_cycle = cycle;
      last_record_cycle = cycle;
      received = received + 1;
    end
  end

  task automatic load_case(input string name);
    integer file;
    integer count;
    file = $fopen({build_dir, "/", name, ".meta"}, "r");
    if (file == 0) $fatal(1, "missing %s.meta", name);
    count = $fscanf(file, "%d %d %d %d %d", case_rows, cfg_count, data_count, exp_count,
                    exp_overflow);
    $fclose(file);
    $readmemh({build_dir, "/", name, ".cfg"}, cfg_words);
    $readmemh({build_dir, "/", name, ".data"}, data_words);
    $readmemh({build_dir, "/", name, ".exp"}, exp_records);
  endtask

  task automatic load_program(input string file_name);
    integer index;
    $readmemh({build_dir, "/", file_name}, program_words);
    for (index = 0; index < 256; index = index + 1) begin
      @(posedge clk);
      prog_wr_en   <= 1'b1;
      prog_wr_addr <= index[7:0];
      prog_wr_data <= program_words[index];
    end
    @(posedge clk);
    prog_wr_en <= 1'b0;
  endtask

  // Push the configuration and data words with random gaps
  task automatic feed();
    integer index;
    bit     offered;
    index = 0;
    while (index < cfg_count && feeding) begin
      cfg_valid <= 1'b1;
      cfg_data  <= cfg_words[index];
      @(posedge clk);
      if (cfg_ready) index = index + 1;
    end
    cfg_valid <= 1'b0;
    index = 0;
    offered = 1'b0;

    // Assign data_valid once per cycle. Verilator commits two nonblocking assignments to one
    // variable in one time step in source order, so a clear at the end of a loop body would
    // win over the set at the top of the next pass.
    while (index < data_count && feeding) begin
      if (!offered && $urandom_range(0, 99) < gaps) begin
        data_valid <= 1'b0;
      end else begin
        data_valid <= 1'b1;
        data_data  <= data_words[index];
        offered = 1'b1;
      end
      @(posedge clk);
      if (offered && data_ready) begin
        index   = index + 1;
        offered = 1'b0;
      end
    end
    data_valid <= 1'b0;
  endtask

  task automatic start_problem();
    @(posedge clk);
    asm_grid_rows <= case_rows[6:0];
    asm_start <= 1'b1;
    @(posedge clk);
    asm_start <= 1'b0;
  endtask

  task automatic run_case(input string name, input integer pressure, input integer gap_rate);
    integer start_cycle;
    load_case(name);
    backpressure = pressure;
    gaps = gap_rate;
    received = 0;
    feeding = 1'b1;
    start_problem();
    start_cycle = cycle;
    fork
      feed();
      begin
        @(posedge asm_done);
      end
    join
    repeat (4) @(posedge clk);
    if (received != exp_count) begin
      $error("%s: %0d records, expected %0d", name, received, exp_count);
      errors = errors + 1;
    end
    if (asm_overflow !== exp_overflow[0]) begin
      $error("%s: overflow %b, expected %0d", name, asm_overflow, exp_overflow);
      errors = errors + 1;
    end
    $display("%s: %0d records checked in %0d cycles, %0d errors so far", name, received,
             cycle - start_cycle, errors);
  endtask

  // Reset in the middle of a program, then run the case again
  task automatic reset_case(input string name, input integer after);
    load_case(name);
    backpressure = 30;
    gaps = 10;
    received = 0;
    feeding = 1'b1;
    start_problem();
    fork
      feed();
      begin
        repeat (after) @(posedge clk);
        rst_n <= 1'b0;
        feeding = 1'b0;
        @(posedge clk);
        if (cfg_ready || data_ready || col_valid) begin
          $error("core takes or offers a transfer in reset");
          errors = errors + 1;
        end
      end
    join_any
    wait fork;
    cfg_valid  <= 1'b0;
    data_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("%s: reset after %0d cycles, %0d records seen", name, after, received);
    if (asm_busy) begin
      $error("core busy after reset");
      errors = errors + 1;
    end
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "no +build=DIR");
    errors = 0;
    received = 0;
    backpressure = 0;
    // Fall behind the design's processes, so that its asynchronous resets act on the random
    // start state
    #0 rst_n = 1'b0;
    asm_start = 1'b0;
    asm_grid_rows = 7'd0;
    prog_wr_en = 1'b0;
    prog_wr_addr = 8'd0;
    prog_wr_data = 64'd0;
    cfg_valid = 1'b0;
    cfg_data = 32'd0;
    data_valid = 1'b0;
    data_data = 35'd0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    $display("loading the program");
    load_program("program.hex");

    run_case("random_x", 0, 0);
    run_case("random_y", 40, 20);
    run_case("scene_cut", 70, 5);
    run_case("no_match", 20, 50);

    // Raise the overflow flag, then see the next problem clear it
    run_case("overflow", 20, 10);
    if (!asm_overflow) begin
      $error("overflow: flag not raised");
      errors = errors + 1;
    end
    run_case("tall", 10, 10);

    // Program RAM keeps its contents across a core reset
    reset_case("tall", 9000);
    run_case("tall", 30, 10);

    run_case("cap", 0, 0);
    $display("cap: %0d cycles per vertex over %0d vertices",
             (last_record_cycle - first_record_cycle) / (exp_count - 1), exp_count);
    if ((last_record_cycle - first_record_cycle) > CAP_MAX_CYCLES * (exp_count - 1)) begin
      $error("cap: above %0d cycles per vertex", CAP_MAX_CYCLES);
      errors = errors + 1;
    end

    // Matrix loads right behind stores take the stored word
    $display("loading the store-to-load program");
    load_program("forward_program.hex");
    run_case("forward", 30, 10);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
