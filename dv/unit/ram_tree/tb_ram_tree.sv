// Staged RAM unit test

`timescale 1ns / 1ps

module ram_tree_lane #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 64,
    parameter int ADDR_W      = 6,
    parameter int GROUP_DEPTH = 16,
    parameter int LEVELS      = 1,
    parameter int SEED        = 1
) (
    input  logic clk,
    input  logic start,
    input  int   random_cycles,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int LATENCY = 1 + 2 * LEVELS;

  typedef struct {
    int               due;
    logic             known;
    logic [WIDTH-1:0] word;
  } read_t;

  logic               rst_n;
  logic               wr_en;
  logic  [ADDR_W-1:0] wr_addr;
  logic  [ WIDTH-1:0] wr_data;
  logic               rd_en;
  logic  [ADDR_W-1:0] rd_addr;
  logic  [ WIDTH-1:0] rd_data;
  logic               rd_valid;

  logic  [ WIDTH-1:0] model       [int];
  read_t              pending     [$];
  int                 written_at  [int];
  int                 recent      [8];
  int                 cycle_count;
  logic               held_known;
  logic  [ WIDTH-1:0] held;

  amv_ram_tree #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .GROUP_DEPTH(GROUP_DEPTH),
      .LEVELS     (LEVELS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rd_data),
      .rd_valid(rd_valid)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Pick an address, often one written lately so that reads follow writes closely
  function automatic int random_address();
    if ($urandom_range(99) < 50) return recent[$urandom_range(7)];
    return $urandom_range(DEPTH - 1);
  endfunction

  // Compare the outputs after an edge with the reads that are due
  task automatic check_outputs();
    logic due;
    due = (pending.size() > 0) && (pending[0].due == cycle_count);
    checks++;
    if (rd_valid !== due) begin
      errors++;
      if (errors < 10)
        $display("%m: cycle %0d, rd_valid %b, expected %b", cycle_count, rd_valid, due);
    end
    if (due) begin
      read_t read = pending.pop_front();
      held_known = read.known;
      held       = read.word;
    end
    if (held_known && rd_data !== held) begin
      errors++;
      if (errors < 10) begin
        $display("%m: cycle %0d, read %h, expected %h%s", cycle_count, rd_data, held,
                 due ? "" : " (held)");
      end
    end
  endtask

  // Apply one cycle at the rising edge and keep the model in step
  task automatic cycle(logic write, int write_address, logic read, int read_address);
    wr_en   <= write;
    wr_addr <= ADDR_W'(write_address);
    wr_data <= random_word();
    rd_en   <= read;
    rd_addr <= ADDR_W'(read_address);
    @(posedge clk);
    cycle_count++;
    if (read) begin
      read_t entry;
      entry.due   = cycle_count + LATENCY - 1;
      entry.known = model.exists(read_address);
      entry.word  = entry.known ? model[read_address] : '0;
      pending.push_back(entry);
    end
    if (write) begin
      model[write_address] = wr_data;
      written_at[write_address] = cycle_count;
      recent[$urandom_range(7)] = write_address;
    end
    #0.1;
    check_outputs();
  endtask

  // Reset with reads and writes in flight; both are lost, so forget what the lost writes held
  task automatic reset_in_flight();
    #0.3;
    rst_n = 1'b0;
    pending.delete();
    held_known = 1'b0;
    foreach (written_at[address]) begin
      if (written_at[address] > cycle_count - LEVELS - 1) model.delete(address);
    end
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    @(posedge clk);
    cycle_count++;
    #0.1;
    if (rd_valid !== 1'b0) begin
      errors++;
      $display("%m: rd_valid %b in reset", rd_valid);
    end
    rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    cycle_count = 0;
    held_known = 1'b0;
    foreach (recent[index]) recent[index] = 0;
    wait (start);
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // Fill every word while reading back the word written just before
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b1, address, address > 0, address > 0 ? address - 1 : 0);
    end

    // Mix reads, writes, idle cycles and same-address collisions, with a reset in the middle
    for (int count = 0; count < random_cycles; count++) begin
      int write_address;
      int read_address;
      write_address = random_address();
      read_address  = ($urandom_range(99) < 15) ? write_address : random_address();
      cycle($urandom_range(99) < 50, write_address, $urandom_range(99) < 60, read_address);
      if (count == random_cycles / 2) reset_in_flight();
    end

    // Read every word back, then drain
    for (int address = 0; address < DEPTH; address++) begin
      cycle(1'b0, 0, 1'b1, address);
    end
    repeat (LATENCY + 2) cycle(1'b0, 0, 1'b0, 0);
    if (pending.size() != 0) begin
      errors++;
      $display("%m: %0d reads never returned", pending.size());
    end

    done <= 1'b1;
  end

endmodule

module tb_ram_tree;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LANES = 9;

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

  // One flat RAM, no stages
  ram_tree_lane #(
      .WIDTH      (16),
      .DEPTH      (40),
      .ADDR_W     (6),
      .GROUP_DEPTH(8),
      .LEVELS     (0),
      .SEED       (31)
  ) u_flat (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[0]),
      .errors       (errors[0]),
      .checks       (checks[0])
  );

  // One level, six groups with a short last group
  ram_tree_lane #(
      .WIDTH      (20),
      .DEPTH      (45),
      .ADDR_W     (6),
      .GROUP_DEPTH(8),
      .LEVELS     (1),
      .SEED       (32)
  ) u_one (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[1]),
      .errors       (errors[1]),
      .checks       (checks[1])
  );

  // One level, a last group of one word
  ram_tree_lane #(
      .WIDTH      (16),
      .DEPTH      (33),
      .ADDR_W     (6),
      .GROUP_DEPTH(16),
      .LEVELS     (1),
      .SEED       (33)
  ) u_one_word (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[2]),
      .errors       (errors[2]),
      .checks       (checks[2])
  );

  // Two levels, 13 groups on 4 branches
  ram_tree_lane #(
      .WIDTH      (13),
      .DEPTH      (100),
      .ADDR_W     (7),
      .GROUP_DEPTH(8),
      .LEVELS     (2),
      .SEED       (34)
  ) u_two (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[3]),
      .errors       (errors[3]),
      .checks       (checks[3])
  );

  // Two levels over a single group
  ram_tree_lane #(
      .WIDTH      (24),
      .DEPTH      (30),
      .ADDR_W     (5),
      .GROUP_DEPTH(64),
      .LEVELS     (2),
      .SEED       (35)
  ) u_single (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[4]),
      .errors       (errors[4]),
      .checks       (checks[4])
  );

  // Three levels, 19 groups on 3 branches
  ram_tree_lane #(
      .WIDTH      (32),
      .DEPTH      (300),
      .ADDR_W     (9),
      .GROUP_DEPTH(16),
      .LEVELS     (3),
      .SEED       (36)
  ) u_three (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[5]),
      .errors       (errors[5]),
      .checks       (checks[5])
  );

  // Three levels, 18 groups of 4 words
  ram_tree_lane #(
      .WIDTH      (9),
      .DEPTH      (70),
      .ADDR_W     (7),
      .GROUP_DEPTH(4),
      .LEVELS     (3),
      .SEED       (37)
  ) u_three_small (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[6]),
      .errors       (errors[6]),
      .checks       (checks[6])
  );

  // Groups of macros with a short last group
  ram_tree_lane #(
      .WIDTH      (58),
      .DEPTH      (1000),
      .ADDR_W     (10),
      .GROUP_DEPTH(128),
      .LEVELS     (2),
      .SEED       (38)
  ) u_macros (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[7]),
      .errors       (errors[7]),
      .checks       (checks[7])
  );

  // Window bank shape
  ram_tree_lane #(
      .WIDTH      (58),
      .DEPTH      (34560),
      .ADDR_W     (16),
      .GROUP_DEPTH(2048),
      .LEVELS     (2),
      .SEED       (39)
  ) u_window (
      .clk          (clk),
      .start        (start),
      .random_cycles(random_cycles),
      .done         (done[8]),
      .errors       (errors[8]),
      .checks       (checks[8])
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  // Compare the group and branch counts with those the shape implies
  task automatic check_shape(string name, int groups, int branches, int want_groups,
                             int want_branches);
    $display("%s: %0d groups, %0d branches a node", name, groups, branches);
    if (groups != want_groups || branches != want_branches) begin
      shape_errors++;
      $display("%s: expected %0d groups, %0d branches a node", name, want_groups, want_branches);
    end
  endtask

  initial begin
    $display("staged RAM test starts");
    check_shape("1 level 20x45", u_one.u_dut.GROUPS, u_one.u_dut.BRANCHES, 6, 6);
    check_shape("1 level 16x33", u_one_word.u_dut.GROUPS, u_one_word.u_dut.BRANCHES, 3, 3);
    check_shape("2 levels 13x100", u_two.u_dut.GROUPS, u_two.u_dut.BRANCHES, 13, 4);
    check_shape("2 levels 24x30", u_single.u_dut.GROUPS, u_single.u_dut.BRANCHES, 1, 1);
    check_shape("3 levels 32x300", u_three.u_dut.GROUPS, u_three.u_dut.BRANCHES, 19, 3);
    check_shape("3 levels 9x70", u_three_small.u_dut.GROUPS, u_three_small.u_dut.BRANCHES, 18, 3);
    check_shape("2 levels 58x1000", u_macros.u_dut.GROUPS, u_macros.u_dut.BRANCHES, 8, 3);
    check_shape("2 levels 58x34560", u_window.u_dut.GROUPS, u_window.u_dut.BRANCHES, 17, 5);
    repeat (2) @(posedge clk);
    start = 1'b1;
    while (done !== {LANES{1'b1}}) begin
      repeat (5000) @(posedge clk);
      $display("staged RAM test: %0d cycles, lanes done %b", cycles, done);
    end
    total_errors = shape_errors;
    total_checks = 0;
    foreach (errors[lane]) begin
      total_errors += errors[lane];
      total_checks += checks[lane];
      $display("lane %0d: %0d checks, %0d errors", lane, checks[lane], errors[lane]);
    end
    if (total_checks < LANES * random_cycles) begin
      $display("too few checks: %0d", total_checks);
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("TEST PASSED: %0d checks", total_checks);
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
