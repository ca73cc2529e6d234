// Normalizer testbench
`timescale 1ns / 1ps

module tb_normalize;

  localparam int RECORDS = 3000;
  localparam int RESET_AT = 700;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [9:0] ZERO_CODE = 10'h155;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         in_valid;
  logic         in_ready;
  logic [175:0] in_data;
  logic         out_valid;
  logic         out_ready;
  logic [ 31:0] out_data;
  logic         out_sof;
  logic         out_eol;

  logic [175:0] stimulus[RECORDS];
  logic [ 33:0] expected[RECORDS];

  string build_dir;
  int sent;
  int received;
  int mismatches;
  int cycle;
  int seed = 1;
  bit driving;
  bit restart;

  always #0.833 clk = ~clk;

  amv_normalize dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_zero_code (ZERO_CODE),
      .norm_in_valid (in_valid),
      .norm_in_ready (in_ready),
      .norm_in_data  (in_data),
      .norm_out_valid(out_valid),
      .norm_out_ready(out_ready),
      .norm_out_data (out_data),
      .norm_out_sof  (out_sof),
      .norm_out_eol  (out_eol)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d of %0d pixels after %0d cycles", received, RECORDS, cycle);
    end
  end

  // Source with random gaps, holding data until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (restart) begin
      in_valid <= 1'b1;
      in_data  <= stimulus[0];
      restart = 1'b0;
    end else if (driving) begin
      if (in_valid && in_ready) begin
        sent = sent + 1;
      end
      if ((!in_valid || in_ready) && sent < RECORDS) begin
        in_valid <= ($urandom_range(0, 3) != 0);
        in_data  <= stimulus[sent];
      end else if (sent >= RECORDS) begin
        in_valid <= 1'b0;
      end
    end
  end

  // Sink with random backpressure and in-order check
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 2) != 0);
    if (rst_n && out_valid && out_ready) begin
      if ({out_eol, out_sof, out_data} !== expected[received]) begin
        mismatches = mismatches + 1;
        if (mismatches <= 10) begin
          $display("mismatch at pixel %0d: got %09h, expected %09h", received,
                   {out_eol, out_sof, out_data}, expected[received]);
        end
      end
      received = received + 1;
    end
  end

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        mismatches = mismatches + 1;
        $display("ready or valid high during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  task automatic wait_received(input int count);
    while (received < count) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "missing +build=<dir>");
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $readmemh({build_dir, "/stimulus.hex"}, stimulus);
    $readmemh({build_dir, "/expected.hex"}, expected);
    $display("normalize: %0d pixels from %s", RECORDS, build_dir);

    // Run until mid-traffic, then reset
    driving = 1'b1;
    reset_block(4);
    wait_received(RESET_AT);
    $display("normalize: reset after %0d pixels, %0d sent", received, sent);
    driving = 1'b0;
    reset_block(3);

    // Replay everything from the start, first word in the first cycle after reset
    sent = 0;
    received = 0;
    restart = 1'b1;
    driving = 1'b1;
    wait_received(RECORDS);
    $display("normalize: %0d pixels checked, %0d mismatches", received, mismatches);

    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
