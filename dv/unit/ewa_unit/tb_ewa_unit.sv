// EWA unit testbench
`timescale 1ns / 1ps

module tb_ewa_unit;

  localparam int LANES = 24;
  localparam int RECORD_W = 69;
  localparam int GROUP_W = LANES + LANES * RECORD_W;
  localparam int JOB_W = 140;
  localparam int MAX_JOBS = 4096;
  localparam int MAX_GROUPS = 8192;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = 200;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic                      frame_start;
  logic [              11:0] panel_w;
  logic [              11:0] panel_h;
  logic [              15:0] lattice;
  logic [              15:0] sigma2_disp;
  logic                      in_valid;
  logic                      in_ready;
  logic [         JOB_W-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [         LANES-1:0] out_mask;
  logic [LANES*RECORD_W-1:0] out_data;
  logic [              47:0] weight_sum;

  logic [JOB_W-1:0] jobs[MAX_JOBS];
  logic [GROUP_W-1:0] groups[MAX_GROUPS];
  int job_count;
  int group_count;
  longint emitted;

  string build_dir;
  int cycle;
  int mismatches;
  int sent;
  int received;
  int ready_percent;
  int valid_percent;
  int stall_left;
  bit sending;
  bit checking;
  bit in_reset;
  int accepted_in_reset;
  int busy_cycles;

  always #0.833 clk = ~clk;

  amv_ewa_unit dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ewa_frame_start(frame_start),
      .ewa_panel_w    (panel_w),
      .ewa_panel_h    (panel_h),
      .ewa_lattice    (lattice),
      .ewa_sigma2_disp(sigma2_disp),
      .ewa_in_valid   (in_valid),
      .ewa_in_ready   (in_ready),
      .ewa_in_data    (in_data),
      .ewa_out_valid  (out_valid),
      .ewa_out_ready  (out_ready),
      .ewa_out_mask   (out_mask),
      .ewa_out_data   (out_data),
      .ewa_weight_sum (weight_sum)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d jobs sent, %0d of %0d groups received", sent, received, group_count);
    end
  end

  // Load one frame of jobs and expected groups
  task automatic load_frame(input string name);
    int file;
    int lattice_word;
    int sigma;
    int width;
    int height;
    file = $fopen({build_dir, "/", name, "_meta.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/%s_meta.txt; run gen.py first", build_dir, name);
    void'($fscanf(file, "%d %d %d %d %d %d %d", width, height, lattice_word, sigma, job_count,
                  group_count, emitted));
    $fclose(file);
    if (job_count > MAX_JOBS || group_count > MAX_GROUPS) $fatal(1, "%s: too many records", name);
    panel_w = 12'(width);
    panel_h = 12'(height);
    lattice = 16'(lattice_word);
    sigma2_disp = 16'(sigma);
    $readmemh({build_dir, "/", name, "_jobs.hex"}, jobs, 0, job_count - 1);
    if (group_count > 0) $readmemh({build_dir, "/", name, "_groups.hex"}, groups, 0, group_count - 1);
    $display("%s: %0dx%0d panel, lattice %h, sigma2_disp %0d, %0d jobs, %0d groups", name, width,
             height, lattice_word, sigma, job_count, group_count);
  endtask

  // Source: random gaps, data held until taken
  always @(posedge clk) begin
    if (in_reset) begin
      if (in_valid && in_ready) accepted_in_reset++;
    end else begin
      if (in_valid && in_ready) sent++;
      if (!in_valid || in_ready) begin
        if (sending && sent < job_count && $urandom_range(0, 99) < valid_percent) begin
          in_valid <= 1'b1;
          in_data  <= jobs[sent];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Sink: random backpressure with occasional long stalls, groups in order
  always @(posedge clk) begin
    if (out_valid && out_ready && checking) begin
      if (received >= group_count) begin
        mismatches++;
        $error("group %0d: more groups than expected", received);
      end else if ({out_mask, out_data} !== groups[received]) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("group %0d: mask %h, expected %h", received, out_mask,
                 groups[received][GROUP_W-1-:LANES]);
          for (int lane = 0; lane < LANES; lane++) begin
            if (out_data[lane*RECORD_W+:RECORD_W] !== groups[received][lane*RECORD_W+:RECORD_W]) begin
              $display("  lane %0d: got %h, expected %h", lane, out_data[lane*RECORD_W+:RECORD_W],
                       groups[received][lane*RECORD_W+:RECORD_W]);
            end
          end
        end
      end
      received++;
      if (received % 500 == 0) $display("  %0d groups checked, %0d mismatches", received, mismatches);
    end
    if (out_valid) busy_cycles++;
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      out_ready  <= 1'b0;
    end else if (ready_percent < 100 && $urandom_range(0, 499) == 0) begin
      stall_left <= $urandom_range(10, 60);
      out_ready  <= 1'b0;
    end else begin
      out_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Frame start, then wait for the first job to be taken
  task automatic start_frame();
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    sent = 0;
    received = 0;
  endtask

  task automatic run_frame(input string name, input int valid_pct, input int ready_pct);
    int start_cycle;
    load_frame(name);
    valid_percent = valid_pct;
    ready_percent = ready_pct;
    start_frame();
    start_cycle = cycle;
    sending  = 1'b1;
    checking = 1'b1;
    wait (received >= group_count && sent >= job_count);
    repeat (DRAIN_CYCLES) @(posedge clk);
    sending = 1'b0;
    if (received != group_count) begin
      mismatches++;
      $error("%s: %0d groups received, %0d expected", name, received, group_count);
    end
    if (weight_sum != 48'(emitted)) begin
      mismatches++;
      $error("%s: emitted weight %0d, expected %0d", name, weight_sum, emitted);
    end
    $display("%s: %0d groups in %0d cycles, emitted weight %0d", name, received, cycle - start_cycle,
             weight_sum);
  endtask

  // Reset in mid-stream, with an access in the first cycle after it
  task automatic reset_in_stream(input string name);
    load_frame(name);
    valid_percent = 90;
    ready_percent = 80;
    start_frame();
    sending  = 1'b1;
    checking = 1'b1;
    wait (received >= group_count / 3);
    @(negedge clk);
    $display("%s: reset after %0d jobs and %0d groups", name, sent, received);
    in_reset = 1'b1;
    sending = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (in_ready || out_valid) begin
        mismatches++;
        $error("%s: in_ready %b or out_valid %b in reset", name, in_ready, out_valid);
      end
    end
    in_valid = 1'b1;
    in_data  = jobs[0];
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (in_ready || out_valid) begin
      mismatches++;
      $error("%s: job taken or group out in the first cycle after reset", name);
    end
    repeat (8) @(posedge clk);
    if (accepted_in_reset != 0 || out_valid) begin
      mismatches++;
      $error("%s: %0d jobs taken before a frame start", name, accepted_in_reset);
    end

    // Keep the offered job until the new frame takes it
    @(negedge clk);
    sent = 0;
    in_reset = 1'b0;
    run_frame(name, 90, 80);
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/unit/ewa_unit";
    $display("tb_ewa_unit: vectors from %s", build_dir);
    frame_start = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    panel_w = '0;
    panel_h = '0;
    lattice = '0;
    sigma2_disp = '0;
    cycle = 0;
    mismatches = 0;
    stall_left = 0;
    sending = 1'b0;
    checking = 1'b0;
    in_reset = 1'b0;
    accepted_in_reset = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("phase 1: frame with random gaps and backpressure");
    run_frame("frame_a", 70, 70);

    $display("phase 2: new lattice and panel at full rate");
    run_frame("frame_b", 100, 100);

    $display("phase 3: reset in mid-stream, then a full frame");
    reset_in_stream("frame_c");

    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("TEST PASSED");
    $finish;
  end

endmodule
