// Inline render stage testbench
`timescale 1ns / 1ps

module tb_render_stage_inline;

  `include "amv_axi.vh"

  localparam int PANEL_W_MAX = 640;
  localparam int VIEW_W_MAX = 320;
  localparam int SET_WORDS = 31;
  localparam int CONTEXT_WORDS = 16;
  localparam int COLUMN_WORDS = 32 * 112;
  localparam int BLANK_LINES = 20;
  localparam int VALID_PERCENT = 85;
  localparam int SCHEDULE_DELAY = 4;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int SMALL_WATCHDOG_CYCLES = 300000;
  localparam int CASES = 6;
  localparam int LIST_MAX = 10;
  localparam int WORD_OUT_DELAY = 29;
  localparam int WORD_PANEL_STEP = 26;
  localparam logic [39:0] WARP_BASE = 40'h270_0000;
  localparam logic [39:0] SLOT_BYTES = 40'h5_4000;
  localparam logic [39:0] PROBLEM_BYTES = 40'h1_5000;

  logic clk = 1'b0;
  logic panel_clk = 1'b0;
  logic rst_n = 1'b1;
  logic panel_rst_n = 1'b1;

  // Stage control
  logic start = 1'b0;
  logic [991:0] set_words = '0;
  logic [1:0] warp_slot = '0;
  logic warp_valid = 1'b0;
  logic [39:0] scratch = '0;
  logic busy;
  logic done;
  logic sums_load;
  logic [47:0] sum_emitted;
  logic [47:0] sum_retired;
  logic [47:0] sum_late;
  logic [47:0] sum_early;
  logic [47:0] sum_discard;
  logic cnt_late_inc;
  logic cnt_early_inc;
  logic late_event;

  // Frame stream
  logic vid_valid = 1'b0;
  logic vid_ready;
  logic [31:0] vid_data = '0;
  logic vid_sof = 1'b0;
  logic vid_eol = 1'b0;
  logic vid_frame_abort = 1'b0;
  logic input_sof;
  logic input_eol;

  // Panel output
  logic retire_grant;
  logic out_valid;
  logic out_ready;
  logic [31:0] out_data;
  logic out_sof;
  logic out_eol;
  logic out_wait;
  logic discard_inc;
  logic underrun_inc;
  logic [31:0] vout_tdata;
  logic vout_tuser;
  logic vout_tlast;
  logic vout_tvalid;
  logic vout_tready;

  // Warp read client and memory
  logic wf_arvalid;
  logic [39:0] wf_araddr;
  logic [7:0] wf_arlen;
  logic tex_arvalid;
  logic fw_awvalid;
  logic fw_wvalid;
  logic [AMV_RD_CLIENTS-1:0] cl_arready;
  logic [AMV_RD_CLIENTS-1:0] cl_rvalid;
  logic cl_rillegal;
  logic cl_rillegal_seen = 1'b0;

  // Note every illegal request that an arbiter reports
  always @(posedge clk) begin
    if (cl_rillegal === 1'b1) cl_rillegal_seen <= 1'b1;
  end
  logic [255:0] cl_rdata;
  logic [1:0] cl_rresp;
  logic cl_rlast;

  // Case data
  int panel_w = PANEL_W_MAX;
  int panel_h = 2 * 180;
  int view_w = VIEW_W_MAX;
  int view_h = 180;
  int line_pixels = 2 * VIEW_W_MAX;
  int pixels = PANEL_W_MAX * 2 * 180;
  int line_cycles = 8889;
  int panel_line_cycles = 4400;
  logic [31:0] context_words[CONTEXT_WORDS];
  logic [31:0] frame_pixels[$];
  logic [31:0] expected[int][$];
  logic [47:0] expected_emitted[int];
  int abort_line[int];
  int abort_pixel[int];
  int reset_after[int];

  // Results
  int cycle = 0;
  int frame_begin = 0;
  int watchdog_cycles = WATCHDOG_CYCLES;
  int errors = 0;
  int done_count = 0;
  int sums_count = 0;
  int sums_at_start = 0;
  int late_pulses = 0;
  int early_pulses = 0;
  int wait_cycles = 0;
  int stall_cycles = 0;
  int underruns = 0;
  int discards = 0;
  logic [47:0] got_emitted;
  logic [47:0] got_retired;
  logic [47:0] got_late;
  logic [47:0] got_early;
  logic [47:0] got_discard;
  bit streaming = 1'b0;

  // Cut of a frame once its output has left
  int cut_frame = -1;
  int cut_rows = 0;
  int cut_lines = 0;

  // Output frames as the panel sees them
  logic [31:0] seen_pixels[int][$];
  int seen_frame = -1;
  int seen_lines[int];
  bit seen_open = 1'b0;

  always #0.833 clk = ~clk;
  always #0.842 panel_clk = ~panel_clk;

  assign input_sof = vid_valid & vid_ready & vid_sof;
  assign input_eol = vid_valid & vid_ready & vid_eol;

  amv_render_stage #(
      .INLINE       (1),
      .PANEL_W_MAX  (PANEL_W_MAX),
      .WINDOW_ADDR_W(12),
      .LINE_DEPTH   (4 * 2 * VIEW_W_MAX),
      .LINE_ADDR_W  (12)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rs_start        (start),
      .rs_set          (set_words),
      .rs_frame        (158'd0),
      .rs_warp_slot    (warp_slot),
      .rs_warp_valid   (warp_valid),
      .rs_scratch      (scratch),
      .rs_busy         (busy),
      .rs_done         (done),
      .rs_sums_load    (sums_load),
      .rs_sum_emitted  (sum_emitted),
      .rs_sum_retired  (sum_retired),
      .rs_sum_late     (sum_late),
      .rs_sum_early    (sum_early),
      .rs_sum_discard  (sum_discard),
      .rs_cnt_late_inc (cnt_late_inc),
      .rs_cnt_early_inc(cnt_early_inc),
      .rs_late_event   (late_event),
      .wf_arvalid      (wf_arvalid),
      .wf_arready      (cl_arready[AMV_RID_WARP_FETCH]),
      .wf_araddr       (wf_araddr),
      .wf_arlen        (wf_arlen),
      .wf_rvalid       (cl_rvalid[AMV_RID_WARP_FETCH]),
      .tex_arvalid     (tex_arvalid),
      .tex_arready     (1'b0),
      .tex_araddr      (),
      .tex_arlen       (),
      .tex_rvalid      (1'b0),
      .rd_rdata        (cl_rdata),
      .rd_rresp        (cl_rresp),
      .rd_rlast        (cl_rlast),
      .fw_awvalid      (fw_awvalid),
      .fw_awready      (1'b0),
      .fw_awaddr       (),
      .fw_awlen        (),
      .fw_wvalid       (fw_wvalid),
      .fw_wready       (1'b0),
      .fw_wdata        (),
      .fw_wstrb        (),
      .fw_bvalid       (1'b0),
      .fw_bresp        (2'b00),
      .vid_valid       (vid_valid),
      .vid_ready       (vid_ready),
      .vid_data        (vid_data),
      .vid_sof         (vid_sof),
      .vid_eol         (vid_eol),
      .vid_frame_abort (vid_frame_abort),
      .out_retire_grant(retire_grant),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_data        (out_data),
      .out_sof         (out_sof),
      .out_eol         (out_eol),
      .out_wait        (out_wait)
  );

  amv_panel_out u_panel_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .panel_clk      (panel_clk),
      .panel_rst_n    (panel_rst_n),
      .cfg_out_delay  (set_words[32*WORD_OUT_DELAY+:6]),
      .cfg_step_y     (set_words[32*WORD_PANEL_STEP+16+:16]),
      .cfg_panel_h    (12'(panel_h)),
      .cfg_view_h     (11'(view_h)),
      .po_frame_start (input_sof),
      .po_line_end    (input_eol),
      .po_retire_grant(retire_grant),
      .po_in_valid    (out_valid),
      .po_in_ready    (out_ready),
      .po_in_data     (out_data),
      .po_in_sof      (out_sof),
      .po_in_eol      (out_eol),
      .po_discard_inc (discard_inc),
      .po_underrun_inc(underrun_inc),
      .vout_tdata     (vout_tdata),
      .vout_tuser     (vout_tuser),
      .vout_tlast     (vout_tlast),
      .vout_tvalid    (vout_tvalid),
      .vout_tready    (vout_tready)
  );

  amv_unit_memory memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .cl_arvalid        ({{(AMV_RD_CLIENTS - 2) {1'b0}}, tex_arvalid, wf_arvalid}),
      .cl_arready        (cl_arready),
      .cl_araddr         ({{(AMV_RD_CLIENTS - 1) {40'd0}}, wf_araddr}),
      .cl_arlen          ({{(AMV_RD_CLIENTS - 1) {8'd0}}, wf_arlen}),
      .cl_rvalid         (cl_rvalid),
      .cl_rdata          (cl_rdata),
      .cl_rresp          (cl_rresp),
      .cl_rlast          (cl_rlast),
      .rd_illegal_valid  (cl_rillegal),
      .rd_illegal_client (),
      .rd_illegal_check  (),
      .cl_awvalid        ('0),
      .cl_awready        (),
      .cl_awaddr         ('0),
      .cl_awlen          ('0),
      .cl_wvalid         ('0),
      .cl_wready         (),
      .cl_wdata          ('0),
      .cl_wstrb          ('0),
      .cl_bvalid         (),
      .cl_bresp          (),
      .wr_illegal_valid  (),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  // Watchdog and progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - frame_begin > watchdog_cycles) begin
      $fatal(1, "watchdog: frame not done after %0d cycles", cycle - frame_begin);
    end
    if ((cycle - frame_begin) % 500000 == 499999) begin
      $display("[%0d] %0d cycles into the frame, window retire row %0d", cycle,
               cycle - frame_begin + 1, dut.win_retire_row);
    end
  end

  // Count events of the stage and the output
  always @(posedge clk) begin
    if (rst_n) begin
      if (done) done_count <= done_count + 1;
      if (cnt_late_inc) late_pulses <= late_pulses + 1;
      if (cnt_early_inc) early_pulses <= early_pulses + 1;
      if (out_wait) wait_cycles <= wait_cycles + 1;
      if (streaming && vid_valid && !vid_ready) stall_cycles <= stall_cycles + 1;
      if (underrun_inc) underruns <= underruns + 1;
      if (discard_inc) discards <= discards + 1;
      if (sums_load) begin
        sums_count  <= sums_count + 1;
        got_emitted <= sum_emitted;
        got_retired <= sum_retired;
        got_late    <= sum_late;
        got_early   <= sum_early;
        got_discard <= sum_discard;
      end
    end
  end

  // Panel sink at the panel rate: at most one row of pixels in each panel line period, two rows
  // in each input line period
  int sink_timer = 0;
  int sink_quota = 0;

  always @(posedge panel_clk) begin
    if (sink_timer >= panel_line_cycles - 1) begin
      sink_timer <= 0;
      sink_quota <= panel_w;
    end else begin
      sink_timer <= sink_timer + 1;
      if (vout_tvalid && vout_tready) sink_quota <= sink_quota - 1;
    end
  end

  assign vout_tready = (sink_quota > 0) && (sink_timer < panel_line_cycles - 1);

  // Collect output frames; words before the first start of frame after a reset are ignored
  always @(posedge panel_clk) begin
    if (panel_rst_n && vout_tvalid && vout_tready) begin
      if (vout_tuser) begin
        seen_frame = seen_frame + 1;
        seen_open = 1'b1;
        seen_pixels[seen_frame] = {};
        seen_lines[seen_frame] = 0;
      end
      if (seen_open) begin
        seen_pixels[seen_frame].push_back(vout_tdata);
        if (vout_tlast) seen_lines[seen_frame] = seen_lines[seen_frame] + 1;
      end
    end
  end

  // Read a hex file with a one-line header
  task automatic read_hex(input string path, ref logic [31:0] words[$]);
    int fd;
    string header;
    logic [31:0] value;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(header, fd));
    while ($fscanf(fd, "%h", value) == 1) words.push_back(value);
    $fclose(fd);
  endtask

  // Place the warp and settings of one case, and read its frames
  task automatic load_case(input string dir, input int index);
    logic [31:0] words[$];
    logic [39:0] region;
    string prefix;

    prefix = $sformatf("%s/case%0d", dir, index);
    read_hex({prefix, "_ctx.hex"}, words);
    if (words.size() != CONTEXT_WORDS)
      $fatal(1, "%s_ctx.hex holds %0d words", prefix, words.size());
    foreach (words[i]) context_words[i] = words[i];
    warp_slot = context_words[0][1:0];
    warp_valid = context_words[1][0];
    scratch = {context_words[2][7:0], context_words[3]};
    expected_emitted[index] = {context_words[4][15:0], context_words[5]};
    abort_line[index] = int'(context_words[7]);
    abort_pixel[index] = int'(context_words[8]);
    reset_after[index] = int'(context_words[9]);
    panel_w = int'(context_words[10]);
    panel_h = int'(context_words[11]);
    view_w = int'(context_words[12]);
    view_h = int'(context_words[13]);
    line_cycles = int'(context_words[14]);
    panel_line_cycles = int'(context_words[15]);
    line_pixels = 2 * view_w;
    pixels = panel_w * panel_h;
    if (panel_w > PANEL_W_MAX || view_w > VIEW_W_MAX || panel_h > 2 * view_h)
      $fatal(1, "%s: panel %0dx%0d or view %0dx%0d out of range", prefix, panel_w, panel_h, view_w,
             view_h);

    read_hex({prefix, "_set.hex"}, words);
    if (words.size() != SET_WORDS) $fatal(1, "%s_set.hex holds %0d words", prefix, words.size());
    set_words = '0;
    foreach (words[i]) set_words[32*i+:32] = words[i];

    read_hex({prefix, "_input.hex"}, frame_pixels);
    if (frame_pixels.size() != line_pixels * view_h)
      $fatal(1, "input frame holds %0d pixels", frame_pixels.size());

    for (int problem = 0; problem < 4; problem++) begin
      read_hex($sformatf("%s_warp%0d.hex", prefix, problem), words);
      if (words.size() != COLUMN_WORDS)
        $fatal(1, "warp problem %0d holds %0d words", problem, words.size());
      region = scratch + WARP_BASE + SLOT_BYTES * warp_slot + PROBLEM_BYTES * problem;
      foreach (words[i]) memory.dram.write32(region + 4 * i, words[i]);
    end

    read_hex({prefix, "_expected.hex"}, words);
    if (words.size() != pixels) $fatal(1, "expected frame holds %0d pixels", words.size());
    expected[index] = words;
  endtask

  // Start the stage a few cycles after each input start of frame, or at the end of the frame
  // before it, as the frame scheduler does
  always @(posedge clk) begin
    if (rst_n && input_sof) begin
      fork
        begin
          repeat (SCHEDULE_DELAY) @(posedge clk);
          while (busy) @(posedge clk);
          @(negedge clk);
          start = 1'b1;
          sums_at_start = sums_count;
          @(negedge clk);
          start = 1'b0;
        end
      join_none
    end
  end

  // Count the render units whose L1 cache is empty, through the hierarchy
  function automatic int empty_caches();
    int empty;
    empty = 0;
    if (dut.g_unit[0].u_l1.used == 0) empty++;
    if (dut.g_unit[1].u_l1.used == 0) empty++;
    if (dut.g_unit[2].u_l1.used == 0) empty++;
    if (dut.g_unit[3].u_l1.used == 0) empty++;
    return empty;
  endfunction

  // Send one frame at one pixel a cycle with random gaps, each line in its line period. A frame
  // that ends early has a short last line, sent straight after the line before it while the render
  // works on that line. The short line stops at the first pixel boundary at which every L1 cache
  // holds entries, or before stop_pixel at the latest.
  task automatic stream_frame(input int lines, input int stop_pixel, input int first_pixel);
    int line_start;
    bit cut_line;
    @(negedge clk);
    streaming = 1'b1;
    cut_lines = lines;
    for (int line = 0; line < lines; line++) begin
      int pixels_in_line;
      int period;
      if (cut_rows > 0 && seen_lines.exists(cut_frame) && seen_lines[cut_frame] >= cut_rows) begin
        $display("[%0d] output frame %0d has left after %0d input lines", cycle, cut_frame, line);
        cut_lines = line;
        break;
      end
      line_start = cycle;
      cut_line = (line == lines - 1 && stop_pixel > 0);
      pixels_in_line = cut_line ? stop_pixel : line_pixels;
      period = line_cycles;
      if (stop_pixel > 0 && line >= lines - 2) period = 0;
      for (int x = (line == 0) ? first_pixel : 0; x < pixels_in_line; x++) begin
        if (cut_line && x > 0 && empty_caches() == 0) begin
          $display("[%0d] early end after %0d pixels of line %0d", cycle, x, line);
          break;
        end
        while ($urandom_range(0, 99) >= VALID_PERCENT) @(negedge clk);
        vid_valid = 1'b1;
        vid_data = frame_pixels[line*line_pixels+x];
        vid_sof = (line == 0 && x == 0);
        vid_eol = (x == line_pixels - 1);
        @(posedge clk);
        while (!vid_ready) @(posedge clk);
        @(negedge clk);
        vid_valid = 1'b0;
        vid_sof = 1'b0;
        vid_eol = 1'b0;
      end
      while (cycle - line_start < period) @(negedge clk);
    end
    streaming = 1'b0;
  endtask

  task automatic blank(input int lines);
    repeat (lines * line_cycles) @(negedge clk);
  endtask

  // Wait for the frame's done pulse
  task automatic wait_done(input string name, input int done_before);
    while (done_count == done_before) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("[%0d] %s: done %0d cycles after its input start of frame", cycle, name,
             cycle - frame_begin);
  endtask

  // Compare an output frame with the model, the first rows only for a frame that ended early
  task automatic check_output(input string name, input int index, input int out_frame,
                              input bit complete);
    int miss;
    int rows;
    logic [31:0] want;
    if (!seen_pixels.exists(out_frame)) begin
      $error("%s: no output frame %0d", name, out_frame);
      errors++;
      return;
    end
    rows = seen_pixels[out_frame].size() / panel_w;
    miss = 0;
    for (int i = 0; i < rows * panel_w; i++) begin
      want = expected[index][i];
      if (seen_pixels[out_frame][i] !== want) begin
        if (miss < LIST_MAX) begin
          $display("%s: pixel (%0d, %0d) is %08h, model %08h", name, i % panel_w, i / panel_w,
                   seen_pixels[out_frame][i], want);
        end
        miss++;
      end
    end
    $display("%s: output frame %0d holds %0d rows (%0d ends of line), %0d pixels differ from the bit-accurate model",
             name, out_frame, rows, seen_lines[out_frame], miss);
    if (miss != 0) begin
      $error("%s: %0d pixels differ from the bit-accurate model", name, miss);
      errors++;
    end
    if (complete && seen_pixels[out_frame].size() != pixels) begin
      $error("%s: output frame holds %0d pixels", name, seen_pixels[out_frame].size());
      errors++;
    end
    if (!complete && (rows == 0 || rows >= panel_h || seen_pixels[out_frame].size() % panel_w != 0)) begin
      $error("%s: a frame that ended early left %0d pixels", name, seen_pixels[out_frame].size());
      errors++;
    end
  endtask

  // Check the weight sums and counts of a frame
  task automatic check_sums(input string name, input int index, input bit complete,
                            input int late_base, input int early_base, input int wait_base,
                            input int stall_base, input int sums_before);
    $display("%s: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d, model emitted %0d",
             name, got_emitted, got_retired, got_late, got_early, got_discard,
             expected_emitted[index]);
    $display("%s: %0d late and %0d early drops, %0d output wait cycles, %0d input stall cycles",
             name, late_pulses - late_base, early_pulses - early_base, wait_cycles - wait_base,
             stall_cycles - stall_base);
    if (sums_count != sums_before + 1) begin
      $error("%s: %0d sum loads", name, sums_count - sums_before);
      errors++;
    end
    if (got_retired + got_late + got_early + got_discard !== got_emitted) begin
      $error("%s: retired, late, early and discarded weight do not add up to the emitted weight",
             name);
      errors++;
    end
    if (complete) begin
      if (got_emitted !== expected_emitted[index] || got_retired !== got_emitted) begin
        $error("%s: weight not all emitted and retired", name);
        errors++;
      end
      if (late_pulses != late_base || early_pulses != early_base || wait_cycles != wait_base ||
          stall_cycles != stall_base) begin
        $error("%s: drops, output waits or input stalls counted", name);
        errors++;
      end
    end else if (got_discard == 0 || got_emitted >= expected_emitted[index]) begin
      $error("%s: nothing discarded at the early end", name);
      errors++;
    end
  endtask

  // End the input frame early; every cache must hold entries at that moment
  task automatic early_end(input string name);
    int empty;
    empty = empty_caches();
    $display("[%0d] %s: early start of frame, %0d caches empty, window retire row %0d", cycle,
             name, empty, dut.win_retire_row);
    if (empty != 0) begin
      $error("%s: %0d caches empty at the early end", name, empty);
      errors++;
    end
  endtask

  task automatic run_frame(input string dir, input int index, input bit cut_after_output = 1'b0);
    string name;
    int late_base;
    int early_base;
    int wait_base;
    int stall_base;
    int done_before;
    bit complete;
    bit first_taken;
    first_taken = 1'b0;
    name = $sformatf("case %0d", index);
    load_case(dir, index);
    complete = (abort_line[index] == 0);
    $display("[%0d] %s: warp slot %0d %s, delay %0d lines", cycle, name, warp_slot,
             warp_valid ? "valid" : "absent", set_words[32*WORD_OUT_DELAY+:6]);
    late_base = late_pulses;
    early_base = early_pulses;
    wait_base = wait_cycles;
    stall_base = stall_cycles;
    done_before = done_count;
    frame_begin = cycle;

    if (reset_after[index] > 0) begin
      fork
        stream_frame(view_h, 0, 0);
      join_none
      repeat (reset_after[index]) @(posedge clk);
      disable fork;
      streaming = 1'b0;
      @(negedge clk);
      $display("[%0d] %s: core reset in mid-frame, retire row %0d", cycle, name,
               dut.win_retire_row);
      rst_n = 1'b0;
      vid_valid = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      late_base = 0;
      early_base = 0;
      done_before = 0;
      done_count = 0;
      sums_count = 0;
      late_pulses = 0;
      early_pulses = 0;
      name = {name, " after reset"};
      frame_begin = cycle;
      // Present the start of frame in the first cycle after the reset
      vid_valid = 1'b1;
      vid_data = frame_pixels[0];
      vid_sof = 1'b1;
      vid_eol = 1'b0;
      @(posedge clk);
      first_taken = vid_ready;
      $display("[%0d] %s: first pixel %s in the first cycle after the reset", cycle, name,
               first_taken ? "taken" : "not taken");
      @(negedge clk);
      vid_valid = 1'b0;
      vid_sof = 1'b0;
    end

    if (cut_after_output) begin
      cut_frame = seen_frame + 1;
      cut_rows = panel_h;
      stream_frame(view_h, 0, 0);
      cut_rows = 0;
      if (cut_lines >= view_h) begin
        $error("%s: the output frame had not left when the input frame ended", name);
        errors++;
      end
      repeat (200) @(negedge clk);
      $display("[%0d] %s: early start of frame after %0d of %0d lines, window retire row %0d",
               cycle, name, cut_lines, view_h, dut.win_retire_row);
      vid_frame_abort = 1'b1;
      @(negedge clk);
      vid_frame_abort = 1'b0;
    end else if (complete) begin
      stream_frame(view_h, 0, first_taken ? 1 : 0);
      blank(BLANK_LINES);
      wait_done(name, done_before);
      check_sums(name, index, 1'b1, late_base, early_base, wait_base, stall_base, sums_at_start);
      repeat (2000) @(posedge clk);
      check_output(name, index, seen_frame, 1'b1);
    end else begin
      stream_frame(abort_line[index] + 1, abort_pixel[index], 0);
      early_end(name);
      vid_frame_abort = 1'b1;
      @(negedge clk);
      vid_frame_abort = 1'b0;
    end
  endtask

  initial begin
    string dir;
    int fd;
    int cases;
    int done_before;
    int late_base;
    int early_base;
    int sums_before;

    if (!$value$plusargs("build=%s", dir)) dir = "build/unit/render_stage_inline";
    $display("tb_render_stage_inline: cases from %s", dir);
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    void'($fscanf(fd, "%d", cases));
    $fclose(fd);
    if (cases != CASES) $fatal(1, "expected %0d cases, found %0d", CASES, cases);

    memory.dram.ar_ready_percent = 70;
    memory.dram.r_valid_percent = 70;
    memory.dram.read_latency_max = 40;
    #0.1;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    panel_rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // A full frame at the smallest delay
    run_frame(dir, 0);

    // A frame that ends early, then a full frame behind it
    done_before = done_count;
    late_base = late_pulses;
    early_base = early_pulses;
    sums_before = sums_count;
    run_frame(dir, 1);
    fork
      begin
        wait_done("case 1", done_before);
        check_sums("case 1", 1, 1'b0, late_base, early_base, wait_cycles, stall_cycles,
                   sums_before);
      end
      run_frame(dir, 2);
    join
    check_output("case 1", 1, 1, 1'b0);

    // A reset in mid-frame, then the frame again at the largest delay
    run_frame(dir, 3);

    // Small frames whose image reaches below the panel. The first is ended by the next start of
    // frame 200 cycles after its whole output has left, before its source rows below the panel
    // have all arrived, and the next frame renders in full.
    watchdog_cycles = SMALL_WATCHDOG_CYCLES;
    done_before = done_count;
    late_base = late_pulses;
    early_base = early_pulses;
    sums_before = sums_count;
    begin
      int wait_base;
      int stall_base;
      int out_frame;
      wait_base = wait_cycles;
      stall_base = stall_cycles;
      run_frame(dir, 4, 1'b1);
      out_frame = cut_frame;
      fork
        begin
          wait_done("case 4", done_before);
          check_sums("case 4", 4, 1'b1, late_base, early_base, wait_base, stall_base,
                     sums_before);
        end
        run_frame(dir, 5);
      join
      check_output("case 4", 4, out_frame, 1'b1);
    end

    $display("Output: %0d underrun cycles, %0d pixels discarded", underruns, discards);
    memory.dram.report();
    errors += memory.dram.error_count;
    if (cl_rillegal_seen) begin
      $error("the read arbiter reported an illegal request");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // Assertions held off up to the first clock edges, as the last process so that the
  // processes above keep their random seeds
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, panel_clk,)

endmodule
