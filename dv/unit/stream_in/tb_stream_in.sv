// Stream input testbench
`timescale 1ns / 1ps

module tb_stream_in;

  localparam int WATCHDOG_CYCLES = 1000000;

  // Input pixel {tlast, tuser, data} and output record {eol, sof, data}
  typedef logic [33:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [10:0] view_w;
  logic [10:0] view_h;
  logic frame_allow;
  logic [31:0] tdata;
  logic tuser;
  logic tlast;
  logic tvalid;
  logic tready;
  logic out_valid;
  logic out_ready;
  logic [31:0] out_data;
  logic out_sof;
  logic out_eol;
  logic frame_start;
  logic frame_end;
  logic truncated;
  logic frame_abort;
  logic frame_keep;
  logic sof_wait;
  logic took;
  logic tready_after_edge;

  word_t stimulus[$];
  word_t expected[$];
  bit expected_flags[$];
  int expected_aborts[$];
  int aborts_seen;
  bit keep_list[$];
  int keep_percent = 100;
  int sofs_taken;
  int frames_dropped;
  int aborts_in_frame;
  int tready_checks;
  int sent;
  int received;
  int frames_ended;
  int mismatches;
  int cycle;
  int allow_percent = 100;
  int ready_percent = 100;
  int valid_percent = 100;
  bit driving;

  always #0.833 clk = ~clk;

  amv_stream_in dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_view_w    (view_w),
      .cfg_view_h    (view_h),
      .si_frame_allow(frame_allow),
      .si_frame_keep (frame_keep),
      .vin_tdata     (tdata),
      .vin_tuser     (tuser),
      .vin_tlast     (tlast),
      .vin_tvalid    (tvalid),
      .vin_tready    (tready),
      .si_valid      (out_valid),
      .si_ready      (out_ready),
      .si_data       (out_data),
      .si_sof        (out_sof),
      .si_eol        (out_eol),
      .si_frame_start(frame_start),
      .si_frame_end  (frame_end),
      .si_truncated  (truncated),
      .si_frame_abort(frame_abort),
      .si_sof_wait   (sof_wait)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d of %0d pixels sent, %0d received after %0d cycles", sent,
             stimulus.size(), received, cycle);
    end
  end

  // Source with random gaps, holding each pixel until taken. It changes its outputs at the
  // falling edge, so that a ready formed from them by logic would change in mid-cycle.
  always @(posedge clk) took <= tvalid && tready;

  always @(negedge clk) begin
    if (!rst_n || !driving) begin
      tvalid <= 1'b0;
    end else begin
      if (took) begin
        sent++;
      end
      if (!tvalid || took) begin
        if (sent < stimulus.size() && $urandom_range(1, 100) <= valid_percent) begin
          tvalid <= 1'b1;
          {tlast, tuser, tdata} <= stimulus[sent];
        end else begin
          tvalid <= 1'b0;
        end
      end
    end
  end

  // Keep or drop each start of frame in turn, as the scheduler decides before letting it in
  always @(posedge clk) begin
    if (rst_n && dut.state == dut.ST_WAIT && dut.take && dut.in_user) begin
      sofs_taken++;
    end
    frame_keep <= (sofs_taken < keep_list.size()) ? keep_list[sofs_taken] : 1'b1;
  end

  // Registered ready: tready may change only at the rising edge
  always @(posedge clk) begin
    #0.2;
    tready_after_edge = tready;
  end

  always @(negedge clk) begin
    #0.2;
    if (rst_n && tready !== tready_after_edge) begin
      mismatches++;
      $display("tready changed in mid-cycle, after the source's outputs changed");
    end
    tready_checks++;
  end

  // Sink and frame events, checked in order
  always @(posedge clk) begin
    out_ready   <= ($urandom_range(1, 100) <= ready_percent);
    frame_allow <= ($urandom_range(1, 100) <= allow_percent);
    if (rst_n && out_valid && out_ready) begin
      word_t got;
      got = {out_eol, out_sof, out_data};
      if (expected.size() == 0) begin
        mismatches++;
        $display("pixel %0d beyond the expected stream: %09h", received, got);
      end else begin
        word_t want;
        want = expected.pop_front();
        if (got !== want) begin
          mismatches++;
          if (mismatches <= 10) begin
            $display("pixel %0d: got %09h, expected %09h", received, got, want);
          end
        end
      end
      received++;
    end
    // An early start of frame ends its frame with an abort pulse in place of the frame end
    if (rst_n && frame_abort) begin
      aborts_seen++;
      if (expected_aborts.size() == 0 || expected_aborts[0] != frames_ended + aborts_seen - 1) begin
        mismatches++;
        $display("abort pulse after %0d frame ends not expected", frames_ended);
      end else begin
        void'(expected_aborts.pop_front());
      end
    end
    if (rst_n && frame_end) begin
      if (expected_aborts.size() != 0 && expected_aborts[0] < frames_ended + aborts_seen) begin
        mismatches++;
        $display("frame %0d ended without its abort pulse", frames_ended);
        void'(expected_aborts.pop_front());
      end
      if (expected_flags.size() == 0) begin
        mismatches++;
        $display("unexpected frame end");
      end else begin
        bit want;
        want = expected_flags.pop_front();
        if (truncated !== want) begin
          mismatches++;
          $display("frame %0d: truncated %0b, expected %0b", frames_ended, truncated, want);
        end
      end
      frames_ended++;
    end
  end

  // Stimulus helpers
  task automatic add_line(input int length, input bit sof, input bit last = 1'b1);
    for (int x = 0; x < length; x++) begin
      stimulus.push_back({last && x == length - 1, sof && x == 0, 2'b00, 30'($urandom())});
    end
  endtask

  task automatic add_frame(input int lines, input int length);
    for (int y = 0; y < lines; y++) begin
      add_line(length, y == 0);
    end
  endtask

  // Draw the keep decision of every start of frame in the stimulus
  task automatic plan_keeps();
    keep_list.delete();
    sofs_taken = 0;
    foreach (stimulus[i]) begin
      if (stimulus[i][32]) keep_list.push_back($urandom_range(1, 100) <= keep_percent);
    end
  endtask

  // Frame stream as the specification defines it, from the input pixels alone
  task automatic model(input int width, input int height, input bit was_synced);
    int length = 2 * width;
    int i = 0;
    int sof = 0;
    int frame_events = frames_ended + aborts_seen;
    bit synced = was_synced;
    bit late = 1'b0;
    expected.delete();
    expected_flags.delete();
    expected_aborts.delete();
    while (i < stimulus.size()) begin
      bit trunc;
      bit early = 1'b0;
      bit complete = 1'b1;
      if (!stimulus[i][32]) begin
        late = late | synced;
        i++;
        continue;
      end
      if (!keep_list[sof]) begin
        sof++;
        frames_dropped++;
        late = 1'b0;
        synced = 1'b0;
        i++;
        while (i < stimulus.size() && !stimulus[i][32]) i++;
        continue;
      end
      sof++;
      trunc = late;
      late = 1'b0;
      synced = 1'b1;
      for (int y = 0; y < height; y++) begin
        int x = 0;
        while (x < length) begin
          word_t p;
          if (i >= stimulus.size()) begin
            complete = 1'b0;
            break;
          end
          p = stimulus[i];
          if (p[32] && !(x == 0 && y == 0)) begin
            early = 1'b1;
            break;
          end
          expected.push_back({x == length - 1, x == 0 && y == 0, p[31:0]});
          i++;
          if (x == length - 1 && !p[33]) begin
            trunc = 1'b1;
            while (i < stimulus.size() && !stimulus[i][32]) begin
              i++;
              if (stimulus[i-1][33]) break;
            end
          end else if (x < length - 1 && p[33]) begin
            trunc = 1'b1;
            for (int k = x + 1; k < length; k++) begin
              expected.push_back({k == length - 1, 1'b0, 32'd0});
            end
            x = length - 1;
          end
          x++;
        end
        if (!complete || early) break;
      end
      if (early) begin
        expected_aborts.push_back(frame_events);
        frame_events++;
      end else if (complete) begin
        expected_flags.push_back(trunc);
        frame_events++;
      end
    end
  endtask

  task automatic run(input string name);
    int start_received = received;
    sent = 0;
    driving = 1'b1;
    while (sent < stimulus.size() || expected.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expected_flags.size() != 0) begin
      mismatches++;
      $display("%s: %0d frame ends missing", name, expected_flags.size());
    end
    $display("%s: %0d input pixels, %0d output pixels, %0d frames, %0d mismatches so far", name,
             stimulus.size(), received - start_received, frames_ended, mismatches);
  endtask

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (tready !== 1'b0 || out_valid !== 1'b0) begin
        mismatches++;
        $display("tready or valid high during reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  initial begin
    string build_dir;
    if (!$value$plusargs("build=%s", build_dir)) begin
      $fatal(1, "missing +build=<dir>");
    end
    driving = 1'b0;
    $display("stream_in: build folder %s", build_dir);
    reset_block(3);

    // Two clean frames at the test size
    view_w = 11'd320;
    view_h = 11'd180;
    stimulus.delete();
    add_frame(180, 640);
    add_frame(180, 640);
    plan_keeps();
    model(320, 180, 1'b0);
    run("clean 320x180");

    // Small frames with every kind of fault, with gaps and backpressure
    view_w = 11'd12;
    view_h = 11'd5;
    valid_percent = 80;
    ready_percent = 60;
    allow_percent = 70;
    stimulus.delete();
    add_line(7, 1'b0);
    add_frame(5, 24);
    add_line(24, 1'b1);
    add_line(31, 1'b0);
    add_line(24, 1'b0);
    add_line(9, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b1);
    add_line(24, 1'b0);
    add_frame(5, 24);
    add_line(24, 1'b0);
    add_line(5, 1'b0);
    add_frame(5, 24);
    add_line(24, 1'b1, 1'b0);
    add_line(24, 1'b0, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_line(26, 1'b0);
    add_line(3, 1'b0);
    add_line(1, 1'b1);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_line(24, 1'b0);
    add_frame(5, 24);
    for (int k = 0; k < 40; k++) begin
      automatic int lines = $urandom_range(3, 7);
      for (int y = 0; y < lines; y++) begin
        add_line($urandom_range(0, 3) == 0 ? $urandom_range(1, 30) : 24, y == 0,
                 $urandom_range(0, 9) != 0);
      end
    end
    add_frame(5, 24);
    keep_percent = 75;
    plan_keeps();
    model(12, 5, 1'b1);
    run("faults");
    keep_percent = 100;

    // Reset in mid-frame, then a start of frame in the first cycle after it
    view_w = 11'd40;
    view_h = 11'd10;
    stimulus.delete();
    add_frame(10, 80);
    plan_keeps();
    model(40, 10, 1'b1);
    sent = 0;
    driving = 1'b1;
    while (sent < 300) @(posedge clk);
    driving = 1'b0;
    $display("reset after %0d pixels", sent);
    reset_block(4);
    expected.delete();
    expected_flags.delete();
    expected_aborts.delete();
    aborts_in_frame = 0;
    valid_percent = 100;
    allow_percent = 100;
    stimulus.delete();
    add_frame(10, 80);
    add_frame(10, 80);
    plan_keeps();
    model(40, 10, 1'b0);

    // The source offers the start of frame in the first cycle after the reset, and tready
    // rises at the edge that ends that cycle
    fork
      begin
        #0.2;
        if (tready !== 1'b0) begin
          mismatches++;
          $display("tready high in the first cycle after reset");
        end
        @(posedge clk);
        #0.2;
        if (tready !== 1'b1 || tvalid !== 1'b1 || tuser !== 1'b1) begin
          mismatches++;
          $display("second cycle after reset: tready %0b, tvalid %0b, tuser %0b", tready, tvalid,
                   tuser);
        end
      end
    join_none
    run("after reset");

    $display("stream_in: %0d pixels, %0d frames, %0d dropped, %0d abort pulses, %0d tready checks, %0d mismatches",
             received, frames_ended, frames_dropped, aborts_seen, tready_checks, mismatches);
    if (frames_dropped == 0) begin
      mismatches++;
      $display("no frame was dropped");
    end
    if (aborts_seen == 0) begin
      mismatches++;
      $display("no early start of frame was exercised");
    end
    if (mismatches != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
