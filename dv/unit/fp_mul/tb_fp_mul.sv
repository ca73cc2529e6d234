// Multiplier unit test
module tb_fp_mul;

  localparam int MAX_VECTORS = 40000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic        in_valid = 1'b0;
  logic [31:0] in_a = '0;
  logic [31:0] in_b = '0;
  logic [15:0] in_tag = '0;
  logic        out_valid;
  logic [31:0] out_word;
  logic        out_overflow;
  logic [15:0] out_tag;

  logic [31:0] vec_a       [MAX_VECTORS];
  logic [31:0] vec_b       [MAX_VECTORS];
  logic [31:0] vec_result  [MAX_VECTORS];
  logic        vec_overflow[MAX_VECTORS];
  int          vector_count;
  int          checked;
  int          mismatches;
  int          cycles;
  string       build_dir;

  always #1 clk = ~clk;

  amv_fp_mul #(
      .TAG_W(16)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_a        (in_a),
      .in_b        (in_b),
      .in_tag      (in_tag),
      .out_valid   (out_valid),
      .out_word    (out_word),
      .out_overflow(out_overflow),
      .out_tag     (out_tag)
  );

  // Read the vectors
  task automatic load_vectors();
    int file;
    int code;
    logic [31:0] a, b, result;
    int overflow;
    file = $fopen({build_dir, "/vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/vectors.txt", build_dir);
    vector_count = 0;
    while (!$feof(file)) begin
      code = $fscanf(file, "%h %h %h %d\n", a, b, result, overflow);
      if (code != 4) break;
      vec_a[vector_count] = a;
      vec_b[vector_count] = b;
      vec_result[vector_count] = result;
      vec_overflow[vector_count] = overflow[0];
      vector_count++;
    end
    $fclose(file);
    $display("tb_fp_mul: %0d vectors loaded", vector_count);
  endtask

  // Compare results in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out_word !== vec_result[checked] || out_overflow !== vec_overflow[checked]
          || out_tag !== checked[15:0]) begin
        mismatches++;
        if (mismatches <= 10)
          $display("MISMATCH %0d: %08h x %08h gave %08h/%0b, expected %08h/%0b", checked,
                   vec_a[checked], vec_b[checked], out_word, out_overflow, vec_result[checked],
                   vec_overflow[checked]);
      end
      checked++;
      if (checked % 5000 == 0) $display("tb_fp_mul: %0d results checked", checked);
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) $fatal(1, "missing +build=<dir>");
    load_vectors();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Drive with random gaps
    for (int index = 0; index < vector_count; index++) begin
      while ($urandom_range(3) == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_a <= vec_a[index];
      in_b <= vec_b[index];
      in_tag <= index[15:0];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);

    if (vector_count == 0) $fatal(1, "no vectors");
    if (checked != vector_count) $error("checked %0d of %0d results", checked, vector_count);
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    if (checked == vector_count) $display("TEST PASSED");
    $finish;
  end

endmodule
