// Fused scalar product unit test
module tb_pcs_dot;

  localparam int LANES = 112;
  localparam int MAX_VECTORS = 3000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic                  in_valid = 1'b0;
  logic [LANES*32-1:0]   in_a = '0;
  logic [LANES*32-1:0]   in_b = '0;
  logic [   LANES-1:0]   in_negate = '0;
  logic                  in_terms_en = 1'b0;
  logic [        31:0]   in_addend = '0;
  logic [        15:0]   in_tag = '0;
  logic                  out_valid;
  logic [        31:0]   out_word;
  logic                  out_overflow;
  logic [        15:0]   out_tag;
  logic                  prod_valid;
  logic [LANES*32-1:0]   prod_word;
  logic [   LANES-1:0]   prod_overflow;
  logic [        15:0]   prod_tag;

  logic [LANES*32-1:0] vec_a       [MAX_VECTORS];
  logic [LANES*32-1:0] vec_b       [MAX_VECTORS];
  logic [LANES*32-1:0] vec_prod    [MAX_VECTORS];
  logic [   LANES-1:0] vec_prod_ovf[MAX_VECTORS];
  logic [   LANES-1:0] vec_negate  [MAX_VECTORS];
  logic                vec_terms_en[MAX_VECTORS];
  logic [        31:0] vec_addend  [MAX_VECTORS];
  logic [        31:0] vec_result  [MAX_VECTORS];
  logic                vec_overflow[MAX_VECTORS];
  int                  vector_count;
  int                  checked;
  int                  products_checked;
  int                  mismatches;
  int                  cycles;
  int                  latency;
  int                  first_issue;
  string               build_dir;

  always #1 clk = ~clk;

  amv_pcs_dot #(
      .LANES(LANES),
      .TAG_W(16)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_a         (in_a),
      .in_b         (in_b),
      .in_negate    (in_negate),
      .in_terms_en  (in_terms_en),
      .in_addend    (in_addend),
      .in_tag       (in_tag),
      .out_valid    (out_valid),
      .out_word     (out_word),
      .out_overflow (out_overflow),
      .out_tag      (out_tag),
      .prod_valid   (prod_valid),
      .prod_word    (prod_word),
      .prod_overflow(prod_overflow),
      .prod_tag     (prod_tag)
  );

  // Read the vectors
  task automatic load_vectors();
    int file;
    int code;
    int terms_en, overflow;
    logic [LANES-1:0] negate, prod_ovf;
    logic [31:0] addend, result, value;
    file = $fopen({build_dir, "/vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/vectors.txt", build_dir);
    vector_count = 0;
    while (!$feof(file) && vector_count < MAX_VECTORS) begin
      code = $fscanf(file, "%d %h %h %h %d %h", terms_en, negate, addend, result, overflow, prod_ovf);
      if (code != 6) break;
      vec_terms_en[vector_count] = terms_en[0];
      vec_negate[vector_count] = negate;
      vec_addend[vector_count] = addend;
      vec_result[vector_count] = result;
      vec_overflow[vector_count] = overflow[0];
      vec_prod_ovf[vector_count] = prod_ovf;
      for (int lane = 0; lane < LANES; lane++) begin
        code = $fscanf(file, "%h", value);
        vec_a[vector_count][lane*32+:32] = value;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        code = $fscanf(file, "%h", value);
        vec_b[vector_count][lane*32+:32] = value;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        code = $fscanf(file, "%h", value);
        vec_prod[vector_count][lane*32+:32] = value;
      end
      vector_count++;
    end
    $fclose(file);
    $display("tb_pcs_dot: %0d vectors loaded", vector_count);
  endtask

  // Compare sums and lane products in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (checked == 0) latency = cycles - first_issue;
      if (out_word !== vec_result[checked] || out_overflow !== vec_overflow[checked]
          || out_tag !== checked[15:0]) begin
        mismatches++;
        if (mismatches <= 10)
          $display("MISMATCH sum %0d: gave %08h/%0b, expected %08h/%0b", checked, out_word,
                   out_overflow, vec_result[checked], vec_overflow[checked]);
      end
      checked++;
      if (checked % 500 == 0) $display("tb_pcs_dot: %0d sums checked", checked);
    end
    if (rst_n && prod_valid) begin
      if (prod_word !== vec_prod[products_checked] || prod_overflow !== vec_prod_ovf[products_checked]
          || prod_tag !== products_checked[15:0]) begin
        mismatches++;
        if (mismatches <= 10) $display("MISMATCH lane products of vector %0d", products_checked);
      end
      products_checked++;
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
      if (index == 0) first_issue = cycles;
      in_valid <= 1'b1;
      in_a <= vec_a[index];
      in_b <= vec_b[index];
      in_negate <= vec_negate[index];
      in_terms_en <= vec_terms_en[index];
      in_addend <= vec_addend[index];
      in_tag <= index[15:0];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (30) @(posedge clk);
    $display("tb_pcs_dot: latency %0d cycles, %0d sums and %0d product sets checked", latency, checked,
             products_checked);

    if (vector_count == 0) $fatal(1, "no vectors");
    if (checked != vector_count || products_checked != vector_count) $error("results missing");
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    if (checked == vector_count && products_checked == vector_count) $display("TEST PASSED");
    $finish;
  end

endmodule
