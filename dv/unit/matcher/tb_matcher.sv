// Matcher testbench
`timescale 1ns / 1ps

module tb_matcher;

  localparam int FEAT_W = 293;
  localparam int REC_W = 66;
  localparam int MAX_WORDS = 4096;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b1;
  logic [       8:0] threshold;
  logic [       4:0] tolerance;
  logic [       3:0] shift;
  logic [       9:0] disp_min;
  logic [       9:0] disp_max;
  logic              feat_valid;
  logic              feat_ready;
  logic [FEAT_W-1:0] feat_data;
  logic              left_valid;
  logic              left_ready;
  logic [ REC_W-1:0] left_data;
  logic              right_valid;
  logic              right_ready;
  logic [ REC_W-1:0] right_data;
  logic              match_count_inc;

  logic [FEAT_W-1:0] features [MAX_WORDS];
  logic [ REC_W-1:0] left_expected [MAX_WORDS];
  logic [ REC_W-1:0] right_expected [MAX_WORDS];
  logic [      31:0] table_words [64];

  string build;
  int cycle;
  int mismatches;
  int left_next;
  int right_next;
  int record_end;
  int match_pulses;
  bit compare_on;

  always #0.833 clk = ~clk;

  amv_matcher dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_threshold  (threshold),
      .cfg_tolerance  (tolerance),
      .cfg_conf_shift (shift),
      .cfg_disp_min   (disp_min),
      .cfg_disp_max   (disp_max),
      .cfg_step_x     (16'd5120),
      .cfg_step_y     (16'd5120),
      .feat_valid     (feat_valid),
      .feat_ready     (feat_ready),
      .feat_data      (feat_data),
      .left_valid     (left_valid),
      .left_ready     (left_ready),
      .left_data      (left_data),
      .right_valid    (right_valid),
      .right_ready    (right_ready),
      .right_data     (right_data),
      .match_count_inc(match_count_inc)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Drain both streams with their own backpressure and compare in order
  always @(posedge clk) begin
    left_ready <= ($urandom_range(99) < 60);
    right_ready <= ($urandom_range(99) < 40);
    if (rst_n && compare_on && left_valid && left_ready) begin
      if (left_next >= record_end || left_data !== left_expected[left_next]) begin
        mismatches++;
        $error("left record %0d: got %h, expected %h", left_next, left_data,
               left_expected[left_next]);
      end
      left_next <= left_next + 1;
    end
    if (rst_n && compare_on && right_valid && right_ready) begin
      if (right_next >= record_end || right_data !== right_expected[right_next]) begin
        mismatches++;
        $error("right record %0d: got %h, expected %h", right_next, right_data,
               right_expected[right_next]);
      end
      right_next <= right_next + 1;
    end
    if (rst_n && compare_on && match_count_inc) begin
      match_pulses <= match_pulses + 1;
    end
  end

  task automatic send(input int first, input int count);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      while ($urandom_range(99) < 20) @(negedge clk);
      feat_valid = 1'b1;
      feat_data = features[first+index];
      @(posedge clk);
      while (!feat_ready) @(posedge clk);
      @(negedge clk);
      feat_valid = 1'b0;
    end
  endtask

  initial begin
    int frames;
    int expected_matches;
    rst_n = 1'b0;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    $readmemh({build, "/features.hex"}, features);
    $readmemh({build, "/left.hex"}, left_expected);
    $readmemh({build, "/right.hex"}, right_expected);
    $readmemh({build, "/frames.hex"}, table_words);
    frames = table_words[0];
    expected_matches = table_words[4*frames+3];
    threshold = table_words[4*frames+4];
    tolerance = table_words[4*frames+5];
    shift = table_words[4*frames+6];
    disp_min = table_words[4*frames+7];
    disp_max = table_words[4*frames+8];
    feat_valid = 1'b0;
    feat_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < frames; frame++) begin
      int first, count, match_base, records;
      first = table_words[1+4*frame];
      count = table_words[2+4*frame];
      match_base = table_words[3+4*frame];
      records = table_words[4+4*frame];

      // Reset in the middle of the last frame, then send it again
      if (frame == frames - 1) begin
        $display("frame %0d: reset after %0d of %0d records", frame, count / 2, count);
        compare_on = 1'b0;
        send(first, count / 2);
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
      end

      left_next = match_base;
      right_next = match_base;
      record_end = match_base + records;
      compare_on = 1'b1;
      $display("frame %0d: %0d feature records, %0d match records expected", frame, count, records);
      send(first, count);
      wait (left_next == record_end && right_next == record_end);
      repeat (40) @(posedge clk);
      $display("frame %0d done, %0d mismatches so far", frame, mismatches);
    end

    if (left_valid || right_valid) begin
      mismatches++;
      $error("records left over");
    end
    if (match_pulses != expected_matches) begin
      mismatches++;
      $error("%0d match pulses, expected %0d", match_pulses, expected_matches);
    end
    $display("%0d match pulses", match_pulses);
    if (mismatches == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches", mismatches);
    end
    $finish;
  end

endmodule
