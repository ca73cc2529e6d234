// Sobel testbench
`timescale 1ns / 1ps

module tb_sobel;

  localparam int MAX_WORDS = 16384;
  localparam int WATCHDOG_CYCLES = 200000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic        sobel_clear;
  logic [ 9:0] sobel_width;
  logic        in_valid;
  logic        in_ready;
  logic [ 7:0] in_luma;
  logic        out_valid;
  logic        out_ready;
  logic [12:0] out_edge;

  logic [ 7:0] rows [MAX_WORDS];
  logic [15:0] edges [MAX_WORDS];
  logic [31:0] sizes [8];

  string build;
  int cycle;
  int mismatches;
  int received;
  int expect_base;
  int expect_count;
  int ready_percent;

  always #0.833 clk = ~clk;

  amv_sobel dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sobel_clear(sobel_clear),
      .sobel_width(sobel_width),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_luma    (in_luma),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_edge   (out_edge)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Take edges with random backpressure and compare exactly
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && out_valid && out_ready) begin
      if (received >= expect_count) begin
        mismatches++;
        $error("extra edge value");
      end else if (out_edge !== edges[expect_base+received][12:0]) begin
        mismatches++;
        if (mismatches < 10) begin
          $error("edge %0d: got %0d expected %0d", received, out_edge,
                 edges[expect_base+received]);
        end
      end
      received++;
    end
  end

  // Send one image with its mirrored lines; stop early when asked
  task automatic run_image(input int index, input int row_base, input int edge_base,
                           input int stop_after);
    int width;
    int height;
    int total;
    int sent;
    bit taken;
    width = sizes[index][31:16];
    height = sizes[index][15:0];
    total = width * (height + 2);
    @(negedge clk);
    sobel_clear = 1'b1;
    sobel_width = width[9:0];
    @(negedge clk);
    sobel_clear = 1'b0;
    expect_base = edge_base;
    expect_count = width * height;
    received = 0;
    sent = 0;
    $display("image %0d: %0dx%0d", index, width, height);
    while (sent < total || received < expect_count) begin
      if (stop_after >= 0 && sent >= stop_after) begin
        in_valid = 1'b0;
        return;
      end
      // Hold a point once offered until it is taken
      if (!in_valid) begin
        in_valid = (sent < total) && ($urandom_range(99) < 85);
      end
      in_luma = rows[row_base+sent];
      #0.1;
      taken = in_valid && in_ready;
      @(negedge clk);
      if (taken) begin
        in_valid = 1'b0;
        sent++;
      end
    end
    repeat (20) @(negedge clk);
    if (received != expect_count) begin
      mismatches++;
      $error("image %0d: %0d edges, expected %0d", index, received, expect_count);
    end
    $display("image %0d: %0d edges checked", index, received);
  endtask

  initial begin
    int row_base[3];
    int edge_base[3];
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/sobel_in.hex"}, rows);
    $readmemh({build, "/sobel_expected.hex"}, edges);
    $readmemh({build, "/sobel_sizes.hex"}, sizes);
    row_base[0] = 0;
    edge_base[0] = 0;
    for (int i = 1; i < 3; i++) begin
      row_base[i] = row_base[i-1] + int'(sizes[i-1][31:16]) * (int'(sizes[i-1][15:0]) + 2);
      edge_base[i] = edge_base[i-1] + int'(sizes[i-1][31:16]) * int'(sizes[i-1][15:0]);
    end

    sobel_clear = 1'b0;
    sobel_width = 10'd512;
    in_valid = 1'b0;
    in_luma = '0;
    ready_percent = 70;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every image with backpressure, then one at full rate
    for (int i = 0; i < 3; i++) begin
      run_image(i, row_base[i], edge_base[i], -1);
    end
    ready_percent = 100;
    run_image(1, row_base[1], edge_base[1], -1);
    ready_percent = 60;

    // Reset in mid-image, then a pixel in the first cycle after reset
    $display("reset in mid-image");
    run_image(0, row_base[0], edge_base[0], 1500);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_luma = rows[0];
    #0.1;
    if (!in_ready) begin
      mismatches++;
      $error("input not ready in the first cycle after reset");
    end
    @(negedge clk);
    in_valid = 1'b0;
    run_image(2, row_base[2], edge_base[2], -1);
    run_image(0, row_base[0], edge_base[0], -1);

    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
