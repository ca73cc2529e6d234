// FFT core testbench
`timescale 1ns / 1ps

module tb_fft;

  localparam int MAX_POINTS = 8192;
  localparam int MAX_CASES = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TOL_PLAIN = 128;
  localparam int TOL_HALVED = 32;

  logic               clk = 1'b0;
  logic               rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic               fft_clear;
  logic        [ 1:0] fft_length;
  logic               fft_inverse;
  logic               fft_halve;
  logic               in_valid;
  logic               in_ready;
  logic               in_keep;
  logic signed [21:0] in_re;
  logic signed [21:0] in_im;
  logic               out_valid;
  logic               out_ready;
  logic signed [21:0] out_re;
  logic signed [21:0] out_im;

  logic        [43:0] inputs [MAX_POINTS];
  logic        [43:0] expected [MAX_POINTS];
  logic        [43:0] numpy_ref [MAX_POINTS];
  logic        [23:0] cases [MAX_CASES];
  int                 case_start [MAX_CASES];

  string build;
  int cycle;
  int mismatches;
  int received;
  int expect_base;
  int expect_count;
  int worst;
  int worst_numpy;
  int exact_errors;
  int tolerance;
  int case_count;
  int ready_percent;

  always #0.833 clk = ~clk;

  amv_fft dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fft_clear  (fft_clear),
      .fft_length (fft_length),
      .fft_inverse(fft_inverse),
      .fft_halve  (fft_halve),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_keep    (in_keep),
      .in_re      (in_re),
      .in_im      (in_im),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_re     (out_re),
      .out_im     (out_im)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic int part_error(logic signed [21:0] got, logic signed [21:0] want);
    int diff;
    diff = int'(got) - int'(want);
    return diff < 0 ? -diff : diff;
  endfunction

  function automatic int point_error(logic signed [21:0] got_re, logic signed [21:0] got_im,
                                     logic [43:0] want);
    int err_re;
    int err_im;
    err_re = part_error(got_re, want[43:22]);
    err_im = part_error(got_im, want[21:0]);
    return err_re > err_im ? err_re : err_im;
  endfunction

  // Take outputs with random backpressure; compare exactly with the model and within bounds with NumPy
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && out_valid && out_ready) begin
      int err;
      int err_numpy;
      if (received >= expect_count) begin
        mismatches++;
        $error("extra output point %0d", received);
      end else begin
        err = point_error(out_re, out_im, expected[expect_base+received]);
        err_numpy = point_error(out_re, out_im, numpy_ref[expect_base+received]);
        if (err > worst) worst = err;
        if (err_numpy > worst_numpy) worst_numpy = err_numpy;
        if (err != 0) begin
          mismatches++;
          exact_errors++;
          if (mismatches < 10) begin
            $error("point %0d: got (%0d, %0d) model (%0d, %0d)", received, out_re, out_im,
                   $signed(expected[expect_base+received][43:22]),
                   $signed(expected[expect_base+received][21:0]));
          end
        end
        if (err_numpy > tolerance) begin
          mismatches++;
          if (mismatches < 10) begin
            $error("point %0d: got (%0d, %0d) NumPy (%0d, %0d), tolerance %0d", received, out_re,
                   out_im, $signed(numpy_ref[expect_base+received][43:22]),
                   $signed(numpy_ref[expect_base+received][21:0]), tolerance);
          end
        end
      end
      received++;
    end
  end

  task automatic clear_core(input int index);
    @(negedge clk);
    fft_clear = 1'b1;
    fft_length = cases[index][21:20];
    fft_inverse = cases[index][19];
    fft_halve = cases[index][18];
    @(negedge clk);
    fft_clear = 1'b0;
  endtask

  // Feed one case, then flush points until every output has arrived
  task automatic run_case(input int index, input int stop_after);
    int length;
    int total;
    int sent;
    bit taken;
    length = 512 >> (cases[index][21:20] == 2'd0 ? 0 : cases[index][21:20] == 2'd1 ? 1 :
                     cases[index][21:20] == 2'd2 ? 4 : 5);
    total = length * int'(cases[index][15:0]);
    clear_core(index);
    expect_base = case_start[index];
    expect_count = total;
    received = 0;
    worst = 0;
    worst_numpy = 0;
    tolerance = cases[index][18] ? TOL_HALVED : TOL_PLAIN;
    sent = 0;
    $display("case %0d: length %0d, inverse %0d, halve %0d, %0d points", index, length,
             cases[index][19], cases[index][18], total);
    while (received < total) begin
      if (stop_after >= 0 && sent >= stop_after) begin
        in_valid = 1'b0;
        return;
      end
      // Hold a point once offered until it is taken
      if (!in_valid) begin
        in_valid = ($urandom_range(99) < 80);
      end
      in_keep = (sent < total);
      in_re = (sent < total) ? inputs[expect_base+sent][43:22] : '0;
      in_im = (sent < total) ? inputs[expect_base+sent][21:0] : '0;
      #0.1;
      taken = in_valid && in_ready;
      @(negedge clk);
      if (taken) begin
        in_valid = 1'b0;
        sent++;
      end
    end
    in_valid = 1'b0;
    $display("case %0d: %0d points, model error %0d, NumPy error %0d (tolerance %0d)", index,
             received, worst, worst_numpy, tolerance);
  endtask

  initial begin
    int point;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/fft_in.hex"}, inputs);
    $readmemh({build, "/fft_expected.hex"}, expected);
    $readmemh({build, "/fft_numpy.hex"}, numpy_ref);
    for (int i = 0; i < MAX_CASES; i++) cases[i] = '0;
    $readmemh({build, "/fft_cases.hex"}, cases);
    point = 0;
    case_count = 0;
    for (int i = 0; i < MAX_CASES && cases[i] != 0; i++) begin
      int length;
      length = 512 >> (cases[i][21:20] == 2'd0 ? 0 : cases[i][21:20] == 2'd1 ? 1 :
                       cases[i][21:20] == 2'd2 ? 4 : 5);
      case_start[i] = point;
      point += length * int'(cases[i][15:0]);
      case_count++;
    end
    $display("loaded %0d cases, %0d points", case_count, point);

    fft_clear = 1'b0;
    fft_length = 2'd0;
    fft_inverse = 1'b0;
    fft_halve = 1'b0;
    in_valid = 1'b0;
    in_keep = 1'b0;
    in_re = '0;
    in_im = '0;
    ready_percent = 70;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every case with backpressure
    for (int i = 0; i < case_count; i++) begin
      run_case(i, -1);
    end

    // Full rate, no backpressure
    ready_percent = 100;
    run_case(1, -1);
    ready_percent = 50;

    // Reset in mid-transform, then a point in the first cycle after reset
    $display("reset in mid-transform");
    run_case(0, 700);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fft_length = 2'd0;
    fft_inverse = 1'b0;
    fft_halve = 1'b0;
    in_valid = 1'b1;
    in_keep = 1'b0;
    rst_n = 1'b1;
    #0.1;
    if (!in_ready) begin
      mismatches++;
      $error("input not ready in the first cycle after reset");
    end
    @(negedge clk);
    in_valid = 1'b0;
    run_case(0, -1);
    run_case(2, -1);

    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches, %0d against the model", mismatches, exact_errors);
    end
    $finish;
  end

endmodule
