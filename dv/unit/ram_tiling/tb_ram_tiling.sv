// RAM wrapper tiling unit test

`timescale 1ns / 1ps

module ram_1r1w_lane #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4,
    parameter int SEED   = 1,
    parameter int ALL    = 0
) (
    input  logic clk,
    input  logic start,
    input  int   random_cycles,
    output logic done,
    output int   errors,
    output int   checks
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] model        [int];
  logic [ WIDTH-1:0] expected;
  logic              expect_valid;
  int                recent       [8];

  amv_ram_1r1w #(
      .WIDTH           (WIDTH),
      .DEPTH           (DEPTH),
      .ADDR_W          (ADDR_W),
      .READ_EVERY_CYCLE(ALL)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Pick an address, often one written lately so that reads hit data
  function automatic int random_address();
    if ($urandom_range(99) < 40) return recent[$urandom_range(7)];
    return $urandom_range(DEPTH - 1);
  endfunction

  // Apply one cycle at the rising edge and keep the model in step
  task automatic cycle(logic write, int write_address, logic read, int read_address);
    wr_en   <= write;
    wr_addr <= ADDR_W'(write_address);
    wr_data <= random_word();
    rd_en   <= read;
    rd_addr <= ADDR_W'(read_address);
    @(posedge clk);
    if (read) begin
      expect_valid = model.exists(read_address);
      if (expect_valid) expected = model[read_address];
    end
    if (write) begin
      model[write_address] = wr_data;
      recent[$urandom_range(7)] = write_address;
    end
    #0.1;
    if (expect_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("%m: read %h at %0d, expected %h%s", rd_data, rd_addr, expected,
                   read ? "" : " (held)");
        end
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    expect_valid = 1'b0;
    foreach (recent[index]) recent[index] = 0;
    wait (start);
    @(posedge clk);

    // Fill every word while reading back the word before
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, address, address > 0, address > 0 ? address - 1 : 0);
    end

    // Mix reads, writes, idle cycles and same-address collisions
    for (int count = 0; count < random_cycles; count++) begin
      int write_address;
      int read_address;
      write_address = random_address();
      read_address  = ($urandom_range(99) < 15) ? write_address : random_address();
      cycle($urandom_range(99) < 50, write_address, $urandom_range(99) < 60, read_address);
    end

    // Read every word back
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b0, 0, 1'b1, address);
    end

    wr_en <= 1'b0;
    rd_en <= 1'b0;
    done  <= 1'b1;
  end

endmodule

module ram_1rw_lane #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 16,
    parameter int ADDR_W = 4,
    parameter int SEED   = 1
) (
    input  logic clk,
    input  logic start,
    input  int   random_cycles,
    output logic done,
    output int   errors,
    output int   checks
);

  logic              en;
  logic              wr_en;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] model        [int];
  logic [ WIDTH-1:0] expected;
  logic              expect_valid;
  int                recent       [8];

  amv_ram_1rw #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic int random_address();
    if ($urandom_range(99) < 40) return recent[$urandom_range(7)];
    return $urandom_range(DEPTH - 1);
  endfunction

  // Apply one cycle at the rising edge and keep the model in step
  task automatic cycle(logic enable, logic write, int address);
    en      <= enable;
    wr_en   <= write;
    addr    <= ADDR_W'(address);
    wr_data <= random_word();
    @(posedge clk);
    if (enable && write) begin
      model[address] = wr_data;
      recent[$urandom_range(7)] = address;
    end else if (enable) begin
      expect_valid = model.exists(address);
      if (expect_valid) expected = model[address];
    end
    #0.1;
    if (expect_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("%m: read %h, expected %h%s", rd_data, expected,
                   (enable && !write) ? "" : " (held)");
        end
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
    wr_data = '0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    expect_valid = 1'b0;
    foreach (recent[index]) recent[index] = 0;
    wait (start);
    @(posedge clk);

    // Fill every word, reading one back now and then
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, 1'b1, address);
      if (address % 7 == 0) cycle(1'b1, 1'b0, address);
    end

    // Mix reads, writes with data held and idle cycles with the write enable set
    for (int count = 0; count < random_cycles; count++) begin
      cycle($urandom_range(99) < 70, $urandom_range(99) < 45, random_address());
    end

    // Read every word back
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, 1'b0, address);
    end

    en    <= 1'b0;
    wr_en <= 1'b0;
    done  <= 1'b1;
  end

endmodule

module tb_ram_tiling;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LANES = 17;

  logic             clk = 1'b0;
  logic             start = 1'b0;
  int               random_cycles = 20000;
  int               cycles = 0;
  logic [LANES-1:0] done;
  int               errors                [LANES];
  int               checks                [LANES];
  int               total_errors;
  int               total_checks;
  int               shape_errors = 0;

  always #1 clk = ~clk;

  // Register file tilings: columns with padding, a partial last row, deep stacks
  ram_1r1w_lane #(
      .WIDTH (140),
      .DEPTH (32),
      .ADDR_W(5),
      .SEED  (11)
  ) u_wide32 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[0]),
      .errors       (errors[0]),
      .checks       (checks[0])
  );

  ram_1r1w_lane #(
      .WIDTH (100),
      .DEPTH (200),
      .ADDR_W(8),
      .SEED  (12)
  ) u_partial (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[1]),
      .errors       (errors[1]),
      .checks       (checks[1])
  );

  ram_1r1w_lane #(
      .WIDTH (13),
      .DEPTH (4608),
      .ADDR_W(13),
      .SEED  (13)
  ) u_deep (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[2]),
      .errors       (errors[2]),
      .checks       (checks[2])
  );

  ram_1r1w_lane #(
      .WIDTH (58),
      .DEPTH (34560),
      .ADDR_W(16),
      .SEED  (14)
  ) u_window (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[3]),
      .errors       (errors[3]),
      .checks       (checks[3])
  );

  ram_1r1w_lane #(
      .WIDTH (100),
      .DEPTH (64),
      .ADDR_W(6),
      .SEED  (15)
  ) u_mid (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[4]),
      .errors       (errors[4]),
      .checks       (checks[4])
  );

  ram_1r1w_lane #(
      .WIDTH (64),
      .DEPTH (64),
      .ADDR_W(6),
      .SEED  (16)
  ) u_small64 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[5]),
      .errors       (errors[5]),
      .checks       (checks[5])
  );

  // Macros read in every cycle, as the assembly program RAM
  ram_1r1w_lane #(
      .WIDTH (64),
      .DEPTH (256),
      .ADDR_W(8),
      .SEED  (20),
      .ALL   (1)
  ) u_read_all (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[15]),
      .errors       (errors[15]),
      .checks       (checks[15])
  );

  // Small arrays: a lane bank in two macros, a short array in three small
  // macros with a partial last row, and two that stay in flops
  ram_1r1w_lane #(
      .WIDTH (32),
      .DEPTH (112),
      .ADDR_W(7),
      .SEED  (17)
  ) u_lane_bank (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[12]),
      .errors       (errors[12]),
      .checks       (checks[12])
  );

  ram_1r1w_lane #(
      .WIDTH (32),
      .DEPTH (80),
      .ADDR_W(7),
      .SEED  (27)
  ) u_short32 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[16]),
      .errors       (errors[16]),
      .checks       (checks[16])
  );

  ram_1r1w_lane #(
      .WIDTH (256),
      .DEPTH (8),
      .ADDR_W(3),
      .SEED  (18)
  ) u_wide8 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[13]),
      .errors       (errors[13]),
      .checks       (checks[13])
  );

  ram_1r1w_lane #(
      .WIDTH (36),
      .DEPTH (12),
      .ADDR_W(4),
      .SEED  (19)
  ) u_flop12 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[14]),
      .errors       (errors[14]),
      .checks       (checks[14])
  );

  // Single-port tilings
  ram_1rw_lane #(
      .WIDTH (32),
      .DEPTH (1024),
      .ADDR_W(10),
      .SEED  (21)
  ) u_stack (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[6]),
      .errors       (errors[6]),
      .checks       (checks[6])
  );

  ram_1rw_lane #(
      .WIDTH (39),
      .DEPTH (3000),
      .ADDR_W(12),
      .SEED  (22)
  ) u_long (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[7]),
      .errors       (errors[7]),
      .checks       (checks[7])
  );

  ram_1rw_lane #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8),
      .SEED  (23)
  ) u_square (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[8]),
      .errors       (errors[8]),
      .checks       (checks[8])
  );

  ram_1rw_lane #(
      .WIDTH (60),
      .DEPTH (100),
      .ADDR_W(7),
      .SEED  (24)
  ) u_short (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[9]),
      .errors       (errors[9]),
      .checks       (checks[9])
  );

  ram_1rw_lane #(
      .WIDTH (50),
      .DEPTH (100),
      .ADDR_W(7),
      .SEED  (25)
  ) u_grid (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[10]),
      .errors       (errors[10]),
      .checks       (checks[10])
  );

  ram_1rw_lane #(
      .WIDTH (16),
      .DEPTH (256),
      .ADDR_W(8),
      .SEED  (26)
  ) u_flop1 (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[11]),
      .errors       (errors[11]),
      .checks       (checks[11])
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  // Compare one tiling with the expected macro grid
  task automatic check_shape(string name, int kind, int rows, int columns, int want_kind,
                             int want_rows, int want_columns);
    $display("%s: macro kind %0d, %0d x %0d macros", name, kind, rows, columns);
    if (kind != want_kind || rows != want_rows || columns != want_columns) begin
      shape_errors++;
      $display("%s: expected kind %0d, %0d x %0d macros", name, want_kind, want_rows, want_columns);
    end
  endtask

  initial begin
    $display("RAM tiling test starts");
`ifdef SYNTHESIS
    check_shape("1r1w 140x32", u_wide32.u_dut.g_macro.KIND, u_wide32.u_dut.g_macro.ROWS,
                u_wide32.u_dut.g_macro.COLUMNS, 0, 1, 4);
    check_shape("1r1w 100x200", u_partial.u_dut.g_macro.KIND, u_partial.u_dut.g_macro.ROWS,
                u_partial.u_dut.g_macro.COLUMNS, 1, 4, 2);
    check_shape("1r1w 13x4608", u_deep.u_dut.g_macro.KIND, u_deep.u_dut.g_macro.ROWS,
                u_deep.u_dut.g_macro.COLUMNS, 1, 72, 1);
    check_shape("1r1w 58x34560", u_window.u_dut.g_macro.KIND, u_window.u_dut.g_macro.ROWS,
                u_window.u_dut.g_macro.COLUMNS, 1, 540, 1);
    check_shape("1r1w 100x64", u_mid.u_dut.g_macro.KIND, u_mid.u_dut.g_macro.ROWS,
                u_mid.u_dut.g_macro.COLUMNS, 1, 1, 2);
    check_shape("1r1w 64x64", u_small64.u_dut.g_macro.KIND, u_small64.u_dut.g_macro.ROWS,
                u_small64.u_dut.g_macro.COLUMNS, 1, 1, 1);
    check_shape("1r1w 32x112", u_lane_bank.u_dut.g_macro.KIND, u_lane_bank.u_dut.g_macro.ROWS,
                u_lane_bank.u_dut.g_macro.COLUMNS, 1, 2, 1);
    check_shape("1r1w 32x80", u_short32.u_dut.g_macro.KIND, u_short32.u_dut.g_macro.ROWS,
                u_short32.u_dut.g_macro.COLUMNS, 0, 3, 1);
    check_shape("1r1w 64x256 every cycle", u_read_all.u_dut.g_macro.KIND,
                u_read_all.u_dut.g_macro.ROWS, u_read_all.u_dut.g_macro.COLUMNS, 1, 4, 1);
    check_shape("1rw 32x1024", u_stack.u_dut.g_macro.KIND, u_stack.u_dut.g_macro.ROWS,
                u_stack.u_dut.g_macro.COLUMNS, 2, 4, 1);
    check_shape("1rw 39x3000", u_long.u_dut.g_macro.KIND, u_long.u_dut.g_macro.ROWS,
                u_long.u_dut.g_macro.COLUMNS, 4, 2, 1);
    check_shape("1rw 256x256", u_square.u_dut.g_macro.KIND, u_square.u_dut.g_macro.ROWS,
                u_square.u_dut.g_macro.COLUMNS, 3, 1, 1);
    check_shape("1rw 60x100", u_short.u_dut.g_macro.KIND, u_short.u_dut.g_macro.ROWS,
                u_short.u_dut.g_macro.COLUMNS, 1, 1, 1);
    check_shape("1rw 50x100", u_grid.u_dut.g_macro.KIND, u_grid.u_dut.g_macro.ROWS,
                u_grid.u_dut.g_macro.COLUMNS, 0, 2, 2);
    $display("flop arrays: 1r1w 256x8 %0d words, 1r1w 36x12 %0d words, 1rw 16x256 %0d words",
             $size(u_wide8.u_dut.g_flop.mem), $size(u_flop12.u_dut.g_flop.mem),
             $size(u_flop1.u_dut.g_flop.mem));
`else
    $display("behavioural models only, no macros");
`endif

    repeat (3) @(posedge clk);
    start = 1'b1;
    $display("traffic starts: fill, %0d random cycles, read back", random_cycles);
    while (done != '1) begin
      repeat (5000) @(posedge clk);
      $display("cycle %0d: %0d of %0d lanes done", cycles, $countones(done), LANES);
    end

    total_errors = shape_errors;
    total_checks = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d reads checked, %0d mismatches", lane, checks[lane], errors[lane]);
      total_errors += errors[lane];
      total_checks += checks[lane];
      if (checks[lane] < 1000) begin
        total_errors++;
        $display("lane %0d: too few reads checked", lane);
      end
    end
    $display("%0d reads checked, %0d mismatches", total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
