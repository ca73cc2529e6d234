// Panel output testbench
`timescale 1ns / 1ps

module tb_panel_out;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PANEL_W = 24;
  localparam int PANEL_H = 16;
  localparam int VIEW_H = 8;
  localparam int DELAY = 2;
  localparam int STEP_Y = 'h2000;
  localparam int LINE_CYCLES = 110;
  localparam int FRAME_LINES = 14;
  localparam int FRAME_CYCLES = LINE_CYCLES * FRAME_LINES;
  localparam int FIFO_ADDR_W = 4;
  localparam int LOST_LIMIT = (1 << FIFO_ADDR_W) + 8;
  localparam int STALE_LIMIT = 6;
  localparam int QUIET_CYCLES = 3000;
  localparam int RELEASE_GUARD = 30;

  logic clk = 1'b0;
  logic panel_clk = 1'b0;
  logic rst_n = 1'b1;
  logic panel_rst_n = 1'b1;

  logic frame_start;
  logic line_end;
  logic grant;
  logic in_valid;
  logic in_ready;
  logic [31:0] in_data;
  logic in_sof;
  logic in_eol;
  logic discard_inc;
  logic underrun_inc;
  logic [31:0] vout_tdata;
  logic vout_tuser;
  logic vout_tlast;
  logic vout_tvalid;
  logic vout_tready;

  // Test controls
  bit driving = 1'b0;
  int view_h = VIEW_H;
  bit check_tail = 1'b0;
  int valid_percent = 100;
  int ready_percent = 100;
  int cycle = 0;
  int errors = 0;

  // Input frame timing
  int frame_cycle = 0;
  int frame_number = 0;
  int lines_seen = 0;
  int lines_before = 0;

  // Window model
  int win_frame = -1;
  int win_grants = 0;
  int src_row = 0;
  int src_pix = 0;

  // Core side tallies since the last check
  int taken = 0;
  int discarded = 0;
  int underrun_counted = 0;
  bit discard_allowed = 1'b1;
  bit discard_closing = 1'b0;
  int resume_frame = -1;
  bit want_resume = 1'b1;
  int resume_start = 0;

  // Panel side scoreboard
  bit resync = 1'b1;
  int stale_budget = 0;
  int exp_frame = 0;
  int exp_row = 0;
  int exp_pix = 0;
  int delivered = 0;
  int frames_delivered = 0;
  int underrun_expected = 0;
  int underrun_checked = 0;
  bit frame_seen = 1'b0;
  bit inside_line = 1'b0;
  logic panel_rst_prev = 1'b0;

  always #0.833 clk = ~clk;
  always #0.842 panel_clk = ~panel_clk;

  amv_panel_out #(
      .FIFO_ADDR_W(FIFO_ADDR_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .panel_clk      (panel_clk),
      .panel_rst_n    (panel_rst_n),
      .cfg_out_delay  (6'(DELAY)),
      .cfg_step_y     (16'(STEP_Y)),
      .cfg_panel_h    (12'(PANEL_H)),
      .cfg_view_h     (11'(view_h)),
      .po_frame_start (frame_start),
      .po_line_end    (line_end),
      .po_retire_grant(grant),
      .po_in_valid    (in_valid),
      .po_in_ready    (in_ready),
      .po_in_data     (in_data),
      .po_in_sof      (in_sof),
      .po_in_eol      (in_eol),
      .po_discard_inc (discard_inc),
      .po_underrun_inc(underrun_inc),
      .vout_tdata     (vout_tdata),
      .vout_tuser     (vout_tuser),
      .vout_tlast     (vout_tlast),
      .vout_tvalid    (vout_tvalid),
      .vout_tready    (vout_tready)
  );

  // Pixel value of a frame position
  function automatic logic [29:0] pixel_value(input int frame, input int row, input int pix);
    logic [31:0] mix;
    mix = frame * 32'd131 + row * 32'd7919 + pix * 32'd104729 + 32'd17;
    mix = mix * 32'd2654435761;
    return mix[31:2] ^ {frame[9:0], row[9:0], pix[9:0]};
  endfunction

  function automatic void fail(input string text);
    $error("%s", text);
    errors++;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d pixels delivered, %0d frames, after %0d cycles", delivered,
             frames_delivered, cycle);
    end
  end

  // Input frames: start of frame, then view_h line ends and blanking
  assign frame_start = rst_n && driving && frame_cycle == 0;
  assign line_end = rst_n && driving && frame_cycle % LINE_CYCLES == LINE_CYCLES - 1 &&
                    frame_cycle / LINE_CYCLES < view_h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle <= 0;
    end else if (driving || frame_cycle != 0) begin
      frame_cycle <= (frame_cycle == FRAME_CYCLES - 1) ? 0 : frame_cycle + 1;
    end
  end

  // Check the retire pacing against the line count
  always @(posedge clk) begin
    lines_before <= lines_seen;
    if (!rst_n) begin
      lines_seen <= 0;
    end else begin
      if (frame_start) begin
        lines_seen   <= 0;
        frame_number <= frame_number + 1;
        if (want_resume) begin
          resume_frame <= frame_number + 1;
          resume_start <= cycle;
          want_resume  <= 1'b0;
        end
      end else if (line_end) begin
        lines_seen <= lines_seen + 1;
      end
      if (grant && !frame_start) begin
        if (!(lines_before == view_h ||
              (lines_before >= DELAY && (lines_before - DELAY + 1) * STEP_Y > win_grants * 4096))) begin
          fail($sformatf("row %0d granted after %0d lines", win_grants, lines_before));
        end
        if (win_grants >= PANEL_H) begin
          fail("grant beyond the panel height");
        end

        // Every row is allowed at step view_h + DELAY - 1, and the rows below the image then
        // leave at the pace of the sink, a row of PANEL_W pixels and at most 12 cycles more each
        if (check_tail && win_grants == PANEL_H - 1) begin
          automatic int below = PANEL_H - STEP_Y * view_h / 4096;
          $display("phase 9: last row granted %0d cycles into the frame", frame_cycle);
          if (frame_cycle > (view_h + DELAY - 1) * LINE_CYCLES + below * (PANEL_W + 12)) begin
            fail($sformatf(
                 "last row granted %0d cycles into a frame of %0d lines", frame_cycle, view_h));
          end
        end
      end
    end
  end

  // Window model: one row of pixels for every grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data <= 32'd0;
      in_sof <= 1'b0;
      in_eol <= 1'b0;
      src_row <= 0;
      src_pix <= 0;
      win_grants <= 0;
      win_frame <= -1;
    end else if (frame_start) begin
      if (win_frame >= 0 && src_row != PANEL_H) begin
        fail($sformatf("frame %0d ended with %0d rows produced", win_frame, src_row));
      end
      if (in_valid) begin
        fail("frame start while a pixel waits");
      end
      in_valid <= 1'b0;
      src_row <= 0;
      src_pix <= 0;
      win_grants <= 0;
      win_frame <= frame_number + 1;
    end else begin
      automatic int row = src_row;
      automatic int pix = src_pix;
      automatic bit free = !in_valid || in_ready;
      if (grant) begin
        win_grants <= win_grants + 1;
      end
      if (in_valid && in_ready) begin
        if (pix == PANEL_W - 1) begin
          pix = 0;
          row = row + 1;
        end else begin
          pix = pix + 1;
        end
        src_row <= row;
        src_pix <= pix;
      end
      if (free) begin
        if (row < win_grants && $urandom_range(1, 100) <= valid_percent) begin
          in_valid <= 1'b1;
          in_data  <= {2'b00, pixel_value(win_frame, row, pix)};
          in_sof   <= row == 0 && pix == 0;
          in_eol   <= pix == PANEL_W - 1;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Core side tallies and the discard window
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      taken <= taken + 1;
    end
    if (discard_inc) begin
      discarded <= discarded + 1;
      if (!discard_allowed) begin
        fail("pixel discarded outside a panel reset");
      end
    end
    if (underrun_inc) begin
      underrun_counted <= underrun_counted + 1;
    end
    discard_allowed <= discard_allowed && !discard_closing;
    discard_closing <= 1'b0;
    if (in_valid && in_ready && in_sof && win_frame == resume_frame && panel_rst_n) begin
      discard_closing <= 1'b1;
    end
  end

  // Sink
  always @(posedge panel_clk) begin
    vout_tready <= !panel_rst_n || $urandom_range(1, 100) <= ready_percent;
  end

  // Panel side scoreboard and underrun reference
  always @(posedge panel_clk) begin
    automatic logic [29:0] want;
    automatic bit jump = 1'b0;
    panel_rst_prev <= panel_rst_n;
    if (!panel_rst_n && vout_tvalid) begin
      fail("vout_tvalid during the panel reset");
    end
    if (panel_rst_n && !panel_rst_prev && vout_tvalid) begin
      fail("vout_tvalid in the first cycle after the panel reset");
    end
    // A line cut by either reset ends there, and counting restarts at the next start of frame
    if (!panel_rst_n || !rst_n) begin
      frame_seen  <= 1'b0;
      inside_line <= 1'b0;
    end else begin
      if (inside_line && !vout_tvalid) begin
        underrun_expected <= underrun_expected + 1;
      end
      if (vout_tvalid && vout_tready) begin
        frame_seen  <= frame_seen || vout_tuser;
        inside_line <= (frame_seen || vout_tuser) && !vout_tlast;
      end
    end
    if (vout_tvalid && vout_tready) begin
      want = pixel_value(exp_frame, exp_row, exp_pix);
      if (resync && !(stale_budget > 0 && vout_tdata[29:0] == want)) begin
        exp_frame = resume_frame;
        exp_row = 0;
        exp_pix = 0;
        want = pixel_value(exp_frame, 0, 0);
        resync = 1'b0;
        jump = 1'b1;
      end else if (resync) begin
        stale_budget = stale_budget - 1;
      end
      if (!resync) begin
        delivered <= delivered + 1;
      end
      if ((jump && resume_frame < 0) || vout_tdata !== {2'b00, want} ||
          vout_tuser !== (exp_row == 0 && exp_pix == 0) || vout_tlast !== (exp_pix == PANEL_W - 1)) begin
        fail($sformatf(
             "pixel %h user %b last %b, expected frame %0d row %0d pixel %0d (%h)",
             vout_tdata,
             vout_tuser,
             vout_tlast,
             exp_frame,
             exp_row,
             exp_pix,
             want
             ));
      end
      if (exp_pix < PANEL_W - 1) begin
        exp_pix = exp_pix + 1;
      end else if (exp_row < PANEL_H - 1) begin
        exp_pix = 0;
        exp_row = exp_row + 1;
      end else begin
        frames_delivered <= frames_delivered + 1;
        exp_pix   = 0;
        exp_row   = 0;
        exp_frame = exp_frame + 1;
      end
    end
  end

  // Reset events. Each reset falls at an edge of its own clock, as the synchronizers of the top
  // assert it, and so between edges of the other clock.
  task automatic panel_reset(input int panel_cycles);
    $display("panel reset for %0d panel cycles at core cycle %0d", panel_cycles, cycle);
    @(posedge panel_clk);
    panel_rst_n <= 1'b0;
    #0.1;
    resync = 1'b1;
    stale_budget = 0;
    resume_frame = -1;
    discard_allowed = 1'b1;
    want_resume = 1'b1;
    repeat (panel_cycles) @(posedge panel_clk);
    #0.1;
    panel_rst_n = 1'b1;

    // A frame whose output started during the reset is given up
    if (!want_resume) begin
      automatic int output_start = resume_start + DELAY * LINE_CYCLES;
      if (output_start > cycle - RELEASE_GUARD && output_start < cycle + RELEASE_GUARD) begin
        fail("test setup: output start too close to the panel reset release");
      end else if (output_start <= cycle) begin
        resume_frame = -1;
        want_resume  = 1'b1;
      end
    end
  endtask

  task automatic core_reset(input int core_cycles);
    $display("core reset for %0d core cycles at core cycle %0d", core_cycles, cycle);
    @(posedge clk);
    rst_n <= 1'b0;
    #0.1;
    resync = 1'b1;
    stale_budget = STALE_LIMIT;
    resume_frame = -1;
    want_resume = 1'b1;
    repeat (core_cycles) @(posedge clk);
    taken = 0;
    discarded = 0;
    underrun_counted = 0;
    underrun_expected = 0;
    underrun_checked = 0;
    delivered = 0;
    #0.1;
    rst_n = 1'b1;
  endtask

  // Wait until output row r of the frame being delivered
  task automatic wait_output_row(input int row);
    while (!(vout_tvalid && vout_tready && exp_row == row && exp_pix == 0)) @(posedge panel_clk);
  endtask

  // Stop after the current frame and let the output drain
  task automatic drain();
    while (frame_cycle != FRAME_CYCLES - 1) @(posedge clk);
    driving = 1'b0;
    repeat (QUIET_CYCLES) @(posedge clk);
  endtask

  task automatic run_frames(input int count);
    driving = 1'b1;
    repeat (count * FRAME_CYCLES) @(posedge clk);
  endtask

  // Compare tallies at a quiet point; lost pixels are allowed only across a reset
  task automatic check(input string phase, input bit resets, input bit want_discard,
                       input bit want_underrun);
    automatic int lost = taken - delivered - discarded;
    $display("%s: %0d taken, %0d delivered, %0d discarded, %0d lost, %0d frames, underrun %0d/%0d",
             phase, taken, delivered, discarded, lost, frames_delivered, underrun_counted,
             underrun_expected);
    if (lost < 0 || lost > (resets ? LOST_LIMIT : 0)) begin
      fail($sformatf("%s: %0d pixels lost", phase, lost));
    end
    if (want_discard && discarded == 0) begin
      fail($sformatf("%s: nothing discarded", phase));
    end
    if (!want_discard && discarded != 0) begin
      fail($sformatf("%s: %0d pixels discarded", phase, discarded));
    end
    if (underrun_counted != underrun_expected) begin
      fail($sformatf(
           "%s: underrun count %0d, expected %0d", phase, underrun_counted, underrun_expected));
    end
    if (want_underrun && underrun_expected == underrun_checked) begin
      fail($sformatf("%s: no underrun exercised", phase));
    end
    if (inside_line || resync) begin
      fail($sformatf("%s: output not at a frame boundary", phase));
    end
    taken = 0;
    delivered = 0;
    discarded = 0;
    underrun_checked = underrun_expected;
    discard_allowed = 1'b0;
  endtask

  initial begin
    string build;
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "missing +build=<dir>");
    end
    vout_tready = 1'b1;

    // Assert both resets with an edge, so that every simulator sees them, and release each
    // just after an edge of its own clock
    #0.1;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    @(posedge panel_clk);
    #0.1;
    panel_rst_n = 1'b1;
    repeat (5) @(negedge clk);

    $display("phase 1: always-ready sink, full-rate source");
    run_frames(3);
    drain();
    check("phase 1", 1'b0, 1'b0, 1'b0);

    $display("phase 2: always-ready sink, source with gaps");
    valid_percent = 45;
    run_frames(3);
    drain();
    check("phase 2", 1'b0, 1'b0, 1'b1);

    $display("phase 3: random sink, source with gaps");
    ready_percent = 60;
    valid_percent = 60;
    run_frames(3);
    drain();
    check("phase 3", 1'b0, 1'b0, 1'b0);

    $display("phase 4: panel reset in mid-frame");
    valid_percent = 100;
    ready_percent = 70;
    driving = 1'b1;
    repeat (FRAME_CYCLES) @(posedge clk);
    wait_output_row(5);
    panel_reset(7);
    run_frames(2);
    drain();
    check("phase 4", 1'b1, 1'b1, 1'b0);

    $display("phase 5: panel reset across a frame start");
    driving = 1'b1;
    while (frame_cycle != FRAME_CYCLES / 2) @(posedge clk);
    panel_reset(FRAME_CYCLES);
    run_frames(2);
    drain();
    check("phase 5", 1'b1, 1'b1, 1'b0);

    $display("phase 6: one-cycle panel reset with a slow source");
    valid_percent = 45;
    driving = 1'b1;
    repeat (FRAME_CYCLES) @(posedge clk);
    wait_output_row(9);
    panel_reset(1);
    run_frames(2);
    drain();
    check("phase 6", 1'b1, 1'b1, 1'b1);

    $display("phase 7: core reset in mid-frame, frame start in its first cycle");
    valid_percent = 60;
    ready_percent = 100;
    driving = 1'b1;
    repeat (FRAME_CYCLES) @(posedge clk);
    wait_output_row(3);
    core_reset(5);
    run_frames(3);
    drain();
    check("phase 7", 1'b1, 1'b0, 1'b0);

    $display("phase 8: core reset while the sink stalls");
    driving = 1'b1;
    repeat (FRAME_CYCLES) @(posedge clk);
    wait_output_row(4);
    ready_percent = 5;
    repeat (200) @(posedge panel_clk);
    core_reset(3);
    repeat (30) @(posedge panel_clk);
    ready_percent = 80;
    run_frames(2);
    drain();
    check("phase 8", 1'b1, 1'b0, 1'b0);

    $display("phase 9: panel taller than the image, always-ready sink");
    valid_percent = 100;
    ready_percent = 100;
    view_h = 2;
    check_tail = 1'b1;
    run_frames(3);
    drain();
    check_tail = 1'b0;
    view_h = VIEW_H;
    check("phase 9", 1'b0, 1'b0, 1'b0);

    if (frames_delivered < 20) begin
      fail($sformatf("only %0d frames delivered", frames_delivered));
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Assertions held off up to the first clock edges, as the last process so that the
  // processes above keep their random seeds
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, panel_clk,)

endmodule
