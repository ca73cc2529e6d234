// Fixed-point conversion unit test
module tb_fp_fixed;

  localparam int MAX_VECTORS = 40000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WIDTH = 32;
  localparam int FRAC = 12;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic        from_valid = 1'b0;
  logic [31:0] from_value = '0;
  logic [15:0] from_tag = '0;
  logic        from_out_valid;
  logic [31:0] from_out_word;
  logic        from_out_overflow;
  logic [15:0] from_out_tag;
  logic        to_valid = 1'b0;
  logic [31:0] to_word = '0;
  logic [15:0] to_tag = '0;
  logic        to_out_valid;
  logic [31:0] to_out_value;
  logic        to_out_overflow;
  logic [15:0] to_out_tag;

  logic [31:0] from_in    [MAX_VECTORS];
  logic [31:0] from_expect[MAX_VECTORS];
  logic        from_flag  [MAX_VECTORS];
  logic [31:0] to_in      [MAX_VECTORS];
  logic [31:0] to_expect  [MAX_VECTORS];
  logic        to_flag    [MAX_VECTORS];
  int          from_count;
  int          to_count;
  int          from_checked;
  int          to_checked;
  int          mismatches;
  int          cycles;
  string       build_dir;

  always #1 clk = ~clk;

  amv_fp_from_fixed #(
      .IN_W (WIDTH),
      .FRAC (FRAC),
      .TAG_W(16)
  ) dut_from (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (from_valid),
      .in_value    (from_value),
      .in_tag      (from_tag),
      .out_valid   (from_out_valid),
      .out_word    (from_out_word),
      .out_overflow(from_out_overflow),
      .out_tag     (from_out_tag)
  );

  amv_fp_to_fixed #(
      .OUT_W(WIDTH),
      .FRAC (FRAC),
      .TAG_W(16)
  ) dut_to (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (to_valid),
      .in_word     (to_word),
      .in_tag      (to_tag),
      .out_valid   (to_out_valid),
      .out_value   (to_out_value),
      .out_overflow(to_out_overflow),
      .out_tag     (to_out_tag)
  );

  // Read one vector file
  task automatic load(input string name, output int count, ref logic [31:0] stimulus[MAX_VECTORS],
                      ref logic [31:0] expected[MAX_VECTORS], ref logic flag[MAX_VECTORS]);
    int file;
    int code;
    logic [31:0] value, result;
    int overflow;
    file = $fopen({build_dir, "/", name}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s", build_dir, name);
    count = 0;
    while (!$feof(file)) begin
      code = $fscanf(file, "%h %h %d\n", value, result, overflow);
      if (code != 3) break;
      stimulus[count] = value;
      expected[count] = result;
      flag[count] = overflow[0];
      count++;
    end
    $fclose(file);
    $display("tb_fp_fixed: %0d vectors loaded from %s", count, name);
  endtask

  // Compare both converters in order
  always @(posedge clk) begin
    if (rst_n && from_out_valid) begin
      if (from_out_word !== from_expect[from_checked] || from_out_overflow !== from_flag[from_checked]
          || from_out_tag !== from_checked[15:0]) begin
        mismatches++;
        if (mismatches <= 10)
          $display("MISMATCH from_fixed %08h gave %08h/%0b, expected %08h/%0b", from_in[from_checked],
                   from_out_word, from_out_overflow, from_expect[from_checked], from_flag[from_checked]);
      end
      from_checked++;
    end
    if (rst_n && to_out_valid) begin
      if (to_out_value !== to_expect[to_checked] || to_out_overflow !== to_flag[to_checked]
          || to_out_tag !== to_checked[15:0]) begin
        mismatches++;
        if (mismatches <= 10)
          $display("MISMATCH to_fixed %08h gave %08h/%0b, expected %08h/%0b", to_in[to_checked],
                   to_out_value, to_out_overflow, to_expect[to_checked], to_flag[to_checked]);
      end
      to_checked++;
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "missing +build=<dir>");
    load("from_fixed.txt", from_count, from_in, from_expect, from_flag);
    load("to_fixed.txt", to_count, to_in, to_expect, to_flag);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Drive both converters with random gaps
    // Assign each valid once per cycle. Verilator commits two nonblocking assignments to one
    // variable in one time step in source order, so a clear at the end of a loop body would
    // win over the set at the top of the next pass.
    fork
      begin
        for (int index = 0; index < from_count;) begin
          if ($urandom_range(3) == 0) begin
            from_valid <= 1'b0;
          end else begin
            from_valid <= 1'b1;
            from_value <= from_in[index];
            from_tag <= index[15:0];
            index++;
          end
          @(posedge clk);
        end
        from_valid <= 1'b0;
      end
      begin
        for (int index = 0; index < to_count;) begin
          if ($urandom_range(3) == 0) begin
            to_valid <= 1'b0;
          end else begin
            to_valid <= 1'b1;
            to_word <= to_in[index];
            to_tag <= index[15:0];
            index++;
          end
          @(posedge clk);
        end
        to_valid <= 1'b0;
      end
    join
    from_valid <= 1'b0;
    to_valid <= 1'b0;
    repeat (10) @(posedge clk);
    $display("tb_fp_fixed: %0d from_fixed and %0d to_fixed results checked", from_checked, to_checked);

    if (from_count == 0 || to_count == 0) $fatal(1, "no vectors");
    if (from_checked != from_count || to_checked != to_count) $error("results missing");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    if (from_checked == from_count && to_checked == to_count) $display("TEST PASSED");
    $finish;
  end

endmodule
