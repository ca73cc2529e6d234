// Render stage testbench
`timescale 1ns / 1ps

module tb_render_stage #(
    parameter int PANEL_W_MAX   = 640,
    parameter int WINDOW_ADDR_W = 12
);

  `include "amv_axi.vh"
  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam int SET_WORDS = 31;
  localparam int CONTEXT_WORDS = 20;
  localparam int FRAME_CYCLES_MAX = 4000000;
  localparam int TOLERANCE = 2;
  localparam int SHARE_TARGET_PPM = 990000;
  localparam int LIST_MAX = 10;
  localparam logic [31:0] SENTINEL = 32'hDEAD_BEEF;
  localparam logic [39:0] WARP_BASE = 40'h270_0000;
  localparam logic [39:0] SLOT_BYTES = 40'h5_4000;
  localparam logic [39:0] PROBLEM_BYTES = 40'h1_5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  // Stage control
  logic start = 1'b0;
  logic [991:0] set_words = '0;
  logic [157:0] frame_record = '0;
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

  // Read clients
  logic wf_arvalid;
  logic [39:0] wf_araddr;
  logic [7:0] wf_arlen;
  logic tex_arvalid;
  logic [39:0] tex_araddr;
  logic [7:0] tex_arlen;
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

  // Write client
  logic fw_awvalid;
  logic [39:0] fw_awaddr;
  logic [7:0] fw_awlen;
  logic fw_wvalid;
  logic [255:0] fw_wdata;
  logic [31:0] fw_wstrb;
  logic [AMV_WR_CLIENTS-1:0] cl_awready;
  logic [AMV_WR_CLIENTS-1:0] cl_wready;
  logic [AMV_WR_CLIENTS-1:0] cl_bvalid;
  logic cl_willegal;
  logic cl_willegal_seen = 1'b0;

  // Note every illegal request that an arbiter reports
  always @(posedge clk) begin
    if (cl_willegal === 1'b1) cl_willegal_seen <= 1'b1;
  end
  logic [1:0] cl_bresp;

  // Case data
  int panel_w;
  int panel_h;
  int view_w;
  int view_h;
  bit float_compared;
  int unit0_splats_model;
  logic [31:0] context_words[CONTEXT_WORDS];
  logic [31:0] expected[$];
  logic [31:0] reference[$];
  logic [47:0] expected_emitted;
  logic [39:0] out_addr;
  logic [31:0] out_stride;
  bit drops;
  bit late_only;

  // Results
  int cycle;
  int frame_begin;
  int late_base;
  int early_base;
  int event_base;
  int errors;
  int done_count;
  int sums_count;
  int late_pulses;
  int early_pulses;
  int late_events;
  logic [47:0] got_emitted;
  logic [47:0] got_retired;
  logic [47:0] got_late;
  logic [47:0] got_early;
  logic [47:0] got_discard;
  int frame_cycles[$];
  string frame_names[$];
  int share_ppm[$];

  always #0.833 clk = ~clk;

  amv_render_stage #(
      .PANEL_W_MAX  (PANEL_W_MAX),
      .WINDOW_ADDR_W(WINDOW_ADDR_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rs_start        (start),
      .rs_set          (set_words),
      .rs_frame        (frame_record),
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
      .tex_arready     (cl_arready[AMV_RID_TEXTURE]),
      .tex_araddr      (tex_araddr),
      .tex_arlen       (tex_arlen),
      .tex_rvalid      (cl_rvalid[AMV_RID_TEXTURE]),
      .rd_rdata        (cl_rdata),
      .rd_rresp        (cl_rresp),
      .rd_rlast        (cl_rlast),
      .fw_awvalid      (fw_awvalid),
      .fw_awready      (cl_awready[AMV_WID_FRAME_WRITER]),
      .fw_awaddr       (fw_awaddr),
      .fw_awlen        (fw_awlen),
      .fw_wvalid       (fw_wvalid),
      .fw_wready       (cl_wready[AMV_WID_FRAME_WRITER]),
      .fw_wdata        (fw_wdata),
      .fw_wstrb        (fw_wstrb),
      .fw_bvalid       (cl_bvalid[AMV_WID_FRAME_WRITER]),
      .fw_bresp        (cl_bresp),
      .vid_valid       (1'b0),
      .vid_ready       (),
      .vid_data        (32'd0),
      .vid_sof         (1'b0),
      .vid_eol         (1'b0),
      .vid_frame_abort (1'b0),
      .out_retire_grant(1'b0),
      .out_valid       (),
      .out_ready       (1'b0),
      .out_data        (),
      .out_sof         (),
      .out_eol         (),
      .out_wait        ()
  );

  amv_unit_memory memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .cl_arvalid        ({{(AMV_RD_CLIENTS - 2) {1'b0}}, tex_arvalid, wf_arvalid}),
      .cl_arready        (cl_arready),
      .cl_araddr         ({{(AMV_RD_CLIENTS - 2) {40'd0}}, tex_araddr, wf_araddr}),
      .cl_arlen          ({{(AMV_RD_CLIENTS - 2) {8'd0}}, tex_arlen, wf_arlen}),
      .cl_rvalid         (cl_rvalid),
      .cl_rdata          (cl_rdata),
      .cl_rresp          (cl_rresp),
      .cl_rlast          (cl_rlast),
      .rd_illegal_valid  (cl_rillegal),
      .rd_illegal_client (),
      .rd_illegal_check  (),
      .cl_awvalid        ({{(AMV_WR_CLIENTS - 1) {1'b0}}, fw_awvalid}),
      .cl_awready        (cl_awready),
      .cl_awaddr         ({{(AMV_WR_CLIENTS - 1) {40'd0}}, fw_awaddr}),
      .cl_awlen          ({{(AMV_WR_CLIENTS - 1) {8'd0}}, fw_awlen}),
      .cl_wvalid         ({{(AMV_WR_CLIENTS - 1) {1'b0}}, fw_wvalid}),
      .cl_wready         (cl_wready),
      .cl_wdata          ({{(AMV_WR_CLIENTS - 1) {256'd0}}, fw_wdata}),
      .cl_wstrb          ({{(AMV_WR_CLIENTS - 1) {32'd0}}, fw_wstrb}),
      .cl_bvalid         (cl_bvalid),
      .cl_bresp          (cl_bresp),
      .wr_illegal_valid  (cl_willegal),
      .wr_illegal_client (),
      .wr_illegal_check  ()
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - frame_begin > FRAME_CYCLES_MAX) begin
      $fatal(1, "watchdog: frame not done after %0d cycles, %0d write beats", cycle - frame_begin,
             memory.dram.w_beats);
    end
    if ((cycle - frame_begin) % 200000 == 199999) begin
      $display("[%0d] %0d cycles into the frame, %0d read beats and %0d write beats so far", cycle,
               cycle - frame_begin + 1, memory.dram.r_beats, memory.dram.w_beats);
    end
  end

  // Record done pulses, sums and drop counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (done) done_count <= done_count + 1;
      if (cnt_late_inc) late_pulses <= late_pulses + 1;
      if (cnt_early_inc) early_pulses <= early_pulses + 1;
      if (late_event) late_events <= late_events + 1;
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

  // Rate monitor of the full-size band
  localparam int UNITS = AMV_RENDER_UNITS;
  localparam int LANES = 24;
  localparam int ROWS_MAX = 64;
  localparam int RATE_ROWS = 16;
  localparam int LINE_TARGET = 8889;
  localparam int FRAME_TARGET = 10000000;
  localparam int VIEW_ROWS_FULL = 1080;
  localparam int CAUSES = 11;
  localparam string CAUSE_NAME[CAUSES] = '{
      "job taken",
      "extra raster pass",
      "L1 flush",
      "window backpressure",
      "L1 eviction",
      "retire throttle",
      "warp band wait",
      "texture wait",
      "other unit full",
      "row start and pipeline",
      "other"
  };

  bit full;
  bit frontend;
  int rate_first;
  int rate_last;
  bit measuring;
  bit l1_flushing;
  longint cause_cycles[CAUSES];
  longint token_cycle[UNITS][ROWS_MAX];
  int tokens_seen[UNITS];
  longint unit_splats[UNITS];
  longint l1_records[UNITS];
  longint unit_groups;
  longint unit_lanes;
  longint unit_passes;
  longint extra_passes;
  longint wide_splats;
  longint window_cycles;
  longint window_records;
  longint window_retires;
  longint retired_pixels;
  longint retire_first;
  longint retire_last;
  longint normalizer_holds;
  longint writer_holds;

  function automatic int popcount(input logic [LANES-1:0] mask);
    popcount = 0;
    for (int lane = 0; lane < LANES; lane++) popcount += int'(mask[lane]);
  endfunction

  // Clear the counts at each start
  task automatic clear_rate();
    foreach (cause_cycles[i]) cause_cycles[i] = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      tokens_seen[unit] = 0;
      unit_splats[unit] = 0;
      l1_records[unit]  = 0;
    end
    unit_groups = 0;
    unit_lanes = 0;
    unit_passes = 0;
    extra_passes = 0;
    wide_splats = 0;
    window_cycles = 0;
    window_records = 0;
    window_retires = 0;
    retired_pixels = 0;
    retire_first = 0;
    retire_last = 0;
    normalizer_holds = 0;
    writer_holds = 0;
    l1_flushing = 1'b0;
  endtask

  // Read the L1 output port of one unit
  function automatic bit l1_out_held(input int unit);
    return dut.merged_valid[unit] && !dut.merged_ready[unit];
  endfunction

  // Count the contribution records of a group that moves, tokens apart
  function automatic int l1_out_records(input int unit);
    int count;
    count = 0;
    if (!dut.merged_valid[unit] || !dut.merged_ready[unit]) return 0;
    for (int record = 0; record < AMV_L1_OUT_RECORDS; record++) begin
      if (dut.merged_mask[unit*AMV_L1_OUT_RECORDS+record] &&
          !dut.merged_data[(unit*AMV_L1_OUT_RECORDS+record)*AMV_ACC_REC_W+AMV_CONTRIB_EOR_BIT])
        count++;
    end
    return count;
  endfunction

  function automatic bit l1_out_token(input int unit);
    bit token;
    token = 1'b0;
    if (!dut.merged_valid[unit] || !dut.merged_ready[unit]) return 1'b0;
    for (int record = 0; record < AMV_L1_OUT_RECORDS; record++) begin
      if (dut.merged_mask[unit*AMV_L1_OUT_RECORDS+record] &&
          dut.merged_data[(unit*AMV_L1_OUT_RECORDS+record)*AMV_ACC_REC_W+AMV_CONTRIB_EOR_BIT])
        token = 1'b1;
    end
    return token;
  endfunction

  // Find why unit 0 took no job this cycle
  function automatic int unit0_cause();
    logic in_valid;
    logic in_ready;
    in_valid = dut.splat_valid[0];
    in_ready = dut.splat_ready[0];
    if (in_valid && in_ready) return 0;
    if (in_valid) begin
      if (dut.g_unit[0].u_ewa.pipe_en && dut.g_unit[0].u_ewa.u_raster.head_valid &&
          !dut.g_unit[0].u_ewa.u_raster.head_last)
        return 1;
      if (!dut.g_unit[0].u_ewa.pipe_en) begin
        if (l1_flushing) return 2;
        if (l1_out_held(0)) return 3;
        return 4;
      end
      return 10;
    end
    case (dut.u_warp_interp.state)
      3'd3: begin
        if (!dut.u_warp_interp.throttle_ok) return 5;
        if (!dut.u_warp_interp.band_ok) return 6;
        return 9;
      end
      3'd4: begin
        if (!dut.u_warp_interp.tex_valid) return 7;
        if (!dut.u_warp_interp.credit_ok) return 8;
        return 9;
      end
      3'd2, 3'd5: return 9;
      default: return 10;
    endcase
  endfunction

  always @(posedge clk) begin
    if (full && rst_n && busy) begin
      // Tokens and splats at the unit inputs
      for (int unit = 0; unit < UNITS; unit++) begin
        if (dut.splat_valid[unit] && dut.splat_ready[unit]) begin
          if (dut.splat_data[unit*AMV_SPLAT_W+AMV_SPLAT_EOR_BIT]) begin
            if (tokens_seen[unit] < ROWS_MAX) token_cycle[unit][tokens_seen[unit]] = cycle;
            tokens_seen[unit]++;
          end else begin
            unit_splats[unit]++;
          end
        end
        l1_records[unit] += l1_out_records(unit);
      end

      // Groups, lanes and passes of unit 0
      if (dut.group_valid[0] && dut.group_ready[0]) begin
        if (dut.group_data[AMV_CONTRIB_EOR_BIT] && dut.group_mask[LANES-1:0] == '0) begin
          l1_flushing = 1'b1;
        end else begin
          unit_groups++;
          unit_lanes += popcount(dut.group_mask[LANES-1:0]);
        end
      end
      if (l1_out_token(0)) l1_flushing = 1'b0;
      if (dut.g_unit[0].u_ewa.pipe_en && dut.g_unit[0].u_ewa.u_raster.head_valid &&
          !dut.g_unit[0].u_ewa.u_raster.head_token) begin
        unit_passes++;
        if (!dut.g_unit[0].u_ewa.u_raster.head_last) extra_passes++;
        if (!dut.g_unit[0].u_ewa.u_raster.head_last &&
            dut.g_unit[0].u_ewa.u_raster.row_base == 5'd0) begin
          wide_splats++;
        end
      end

      // Retire path toward the frame writer
      if (dut.retired_valid && dut.retired_ready) begin
        if (retired_pixels == 0) retire_first = cycle;
        retire_last = cycle;
        retired_pixels++;
      end
      if (dut.retired_valid && !dut.retired_ready) normalizer_holds++;
      if (dut.pixel_valid && !dut.pixel_ready) writer_holds++;

      // Stalls and bank load between the tokens of the measured rows
      measuring = tokens_seen[0] > rate_first && tokens_seen[0] <= rate_last;
      if (measuring) begin
        cause_cycles[unit0_cause()]++;
        window_cycles++;
        for (int unit = 0; unit < UNITS; unit++) window_records += l1_out_records(unit);
        if (dut.retired_valid && dut.retired_ready) window_retires += 3;
      end
    end
  end

  task automatic start_rate();
    rate_first = (view_h - RATE_ROWS) / 2 - 1;
    if (rate_first < 0) $fatal(1, "the full-size band needs at least %0d rows", RATE_ROWS + 1);
    rate_last = rate_first + RATE_ROWS;
    clear_rate();
  endtask

  // Report the rate figures of the band
  task automatic report_rate(input int frame_total);
    longint all_splats;
    longint all_records;
    longint line_cycles[UNITS];
    longint frame_estimate;
    real bank_load;
    all_splats  = 0;
    all_records = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      all_splats += unit_splats[unit];
      all_records += l1_records[unit];
      if (tokens_seen[unit] != view_h) begin
        $error("full: unit %0d passed %0d tokens, %0d rows", unit, tokens_seen[unit], view_h);
        errors++;
        line_cycles[unit] = 0;
      end else begin
        line_cycles[unit] =
            (token_cycle[unit][rate_last] - token_cycle[unit][rate_first]) / RATE_ROWS;
      end
    end
    if (unit_splats[0] != longint'(unit0_splats_model)) begin
      $error("full: unit 0 took %0d splats, model %0d", unit_splats[0], unit0_splats_model);
      errors++;
    end
    $display("full: %0dx%0d views, %0d source rows, panel %0d wide cut to %0d rows", view_w,
             view_h, view_h, panel_w, panel_h);
    $display("full: unit 0 cycles per input line %0d over source rows %0d to %0d, target %0d",
             line_cycles[0], rate_first + 1, rate_last, LINE_TARGET);
    for (int unit = 1; unit < UNITS; unit++) begin
      $display("full: unit %0d cycles per input line %0d", unit, line_cycles[unit]);
    end
    $display("full: unit 0 cycles per input line by cause:");
    foreach (cause_cycles[i]) begin
      $display("full:   %s %0d", CAUSE_NAME[i], cause_cycles[i] / RATE_ROWS);
    end
    $display("full: unit 0 splats %0d, %0d per input line, %0.3f a cycle", unit_splats[0],
             unit_splats[0] / view_h,
             real'(unit_splats[0]) / real'(view_h) / real'(line_cycles[0]));
    $display(
        "full: unit 0 passes per splat %0.3f, %0d splats wider than one pass, %0.1f lanes emitted per group",
        real'(unit_passes) / real'(unit_splats[0]), wide_splats,
        real'(unit_lanes) / real'(unit_groups));
    if (line_cycles[0] > LINE_TARGET) begin
      $error("full: unit 0 takes %0d cycles per input line, target %0d", line_cycles[0],
             LINE_TARGET);
      errors++;
    end
    if (frontend) begin
      $display("full: front end only, %0d cycles to the last token of unit 0", frame_total);
      return;
    end

    // Caches, window and retire path
    $display("full: records per splat %0.2f for unit 0, %0.2f for all units",
             real'(l1_records[0]) / real'(unit_splats[0]), real'(all_records) / real'(all_splats));
    bank_load = real'(window_records + window_retires) /
        real'(longint'(AMV_WINDOW_BANKS) * window_cycles);
    $display("full: bank load %0.3f (%0d records and %0d retires over %0d banks and %0d cycles)",
             bank_load, window_records, window_retires, AMV_WINDOW_BANKS, window_cycles);
    $display(
        "full: retire path %0d pixels in %0d cycles, normalizer held the window %0d cycles, frame writer held the normalizer %0d cycles",
        retired_pixels, retire_last - retire_first + 1, normalizer_holds, writer_holds);
    frame_estimate = longint'(frame_total) + longint'(VIEW_ROWS_FULL - view_h) * line_cycles[0];
    $display("full: band frame %0d cycles, m2m frame estimate %0d cycles against %0d", frame_total,
             frame_estimate, FRAME_TARGET);
    if (frame_estimate > longint'(FRAME_TARGET)) begin
      $error("full: the m2m frame estimate misses the frame period");
      errors++;
    end
  endtask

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

  // Place one case in memory and on the stage inputs
  task automatic load_case(input string dir, input int index);
    logic [31:0] words[$];
    logic [39:0] in_addr;
    logic [31:0] in_stride;
    logic [39:0] region;
    string prefix;

    prefix = $sformatf("%s/case%0d", dir, index);
    read_hex({prefix, "_ctx.hex"}, words);
    if (words.size() != CONTEXT_WORDS)
      $fatal(1, "%s_ctx.hex holds %0d words", prefix, words.size());
    foreach (words[i]) context_words[i] = words[i];
    in_addr = {context_words[0][7:0], context_words[1]};
    in_stride = context_words[2];
    out_addr = {context_words[3][7:0], context_words[4]};
    out_stride = context_words[5];
    warp_slot = context_words[6][1:0];
    warp_valid = context_words[7][0];
    scratch = {context_words[8][7:0], context_words[9]};
    expected_emitted = {context_words[10][15:0], context_words[11]};
    drops = context_words[13] != 0;
    late_only = context_words[13] == 2;
    panel_w = int'(context_words[14]);
    panel_h = int'(context_words[15]);
    view_w = int'(context_words[16]);
    view_h = int'(context_words[17]);
    float_compared = context_words[18][0];
    unit0_splats_model = int'(context_words[19]);
    if (panel_w > PANEL_W_MAX) $fatal(1, "panel width %0d above %0d", panel_w, PANEL_W_MAX);

    read_hex({prefix, "_set.hex"}, words);
    if (words.size() != SET_WORDS) $fatal(1, "%s_set.hex holds %0d words", prefix, words.size());
    set_words = '0;
    foreach (words[i]) set_words[32*i+:32] = words[i];
    frame_record = '0;
    frame_record[39:0] = in_addr;
    frame_record[71:40] = in_stride;
    frame_record[111:72] = out_addr;
    frame_record[143:112] = out_stride;

    // Input frame, row by row at its stride
    read_hex({prefix, "_input.hex"}, words);
    if (words.size() != 2 * view_w * view_h)
      $fatal(1, "input frame holds %0d pixels", words.size());
    for (int row = 0; row < view_h; row++) begin
      for (int x = 0; x < 2 * view_w; x++) begin
        memory.dram.write32(in_addr + row * in_stride + 4 * x, words[row*2*view_w+x]);
      end
    end

    // Warp slot, every column padded to 112 words
    for (int problem = 0; problem < 4; problem++) begin
      read_hex($sformatf("%s_warp%0d.hex", prefix, problem), words);
      if (words.size() % 112 != 0)
        $fatal(1, "warp problem %0d holds %0d words", problem, words.size());
      region = scratch + WARP_BASE + SLOT_BYTES * warp_slot + PROBLEM_BYTES * problem;
      foreach (words[i]) memory.dram.write32(region + 4 * i, words[i]);
    end

    // Output area and the gaps between its rows
    for (int row = 0; row < panel_h; row++) begin
      for (int word = 0; word < out_stride / 4; word++) begin
        memory.dram.write32(out_addr + row * out_stride + 4 * word, SENTINEL);
      end
    end

    if (drops) return;
    read_hex({prefix, "_expected.hex"}, expected);
    read_hex({prefix, "_float.hex"}, reference);
    if (expected.size() != panel_w * panel_h || reference.size() != panel_w * panel_h) begin
      $fatal(1, "expected frames hold %0d and %0d pixels", expected.size(), reference.size());
    end
  endtask

  // Pulse the start in the next cycle
  task automatic pulse_start();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic wait_done(input string name);
    int done_before;
    done_before = done_count;
    while (done_count == done_before) @(posedge clk);
    @(negedge clk);
    if (busy) begin
      $error("%s: busy after the done pulse", name);
      errors++;
    end
  endtask

  // Reset the stage and the DRAM ports in mid-frame, then start again in the first cycle after it
  task automatic reset_mid_frame(input int after);
    repeat (after) @(posedge clk);
    $display("[%0d] reset in mid-frame after %0d cycles, %0d write beats", cycle, after,
             memory.dram.w_beats);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    frame_begin = cycle;
    @(negedge clk);
    start = 1'b0;
    if (!busy) begin
      $error("start in the first cycle after the reset was not taken");
      errors++;
    end
  endtask

  // Compare the written frame with the model
  task automatic check_frame(input string name);
    int exact_miss;
    int gap_miss;
    int near_miss;
    int subpixels;
    int ppm;
    logic [31:0] got;
    logic [31:0] want;

    exact_miss = 0;
    gap_miss   = 0;
    near_miss  = 0;
    subpixels  = 0;
    for (int row = 0; row < panel_h; row++) begin
      for (int x = 0; x < panel_w; x++) begin
        got  = memory.dram.read32(out_addr + row * out_stride + 4 * x);
        want = expected[row*panel_w+x];
        if (got !== want) begin
          if (exact_miss < LIST_MAX) begin
            $display("%s: pixel (%0d, %0d) is %08h, model %08h", name, x, row, got, want);
          end
          exact_miss++;
        end
        for (int channel = 0; channel < 3; channel++) begin
          int code;
          int ref_code;
          code = int'(got[20-10*channel+:10]);
          ref_code = int'(reference[row*panel_w+x][20-10*channel+:10]);
          subpixels++;
          if (code - ref_code > TOLERANCE || ref_code - code > TOLERANCE) begin
            if (near_miss < LIST_MAX) begin
              $display("%s: subpixel %0d of row %0d is %0d, float64 model %0d", name,
                       3 * x + channel, row, code, ref_code);
            end
            near_miss++;
          end
        end
      end
      for (int word = panel_w; word < out_stride / 4; word++) begin
        if (memory.dram.read32(out_addr + row * out_stride + 4 * word) !== SENTINEL) gap_miss++;
      end
    end
    ppm = int'((longint'(subpixels - near_miss) * 1000000) / subpixels);
    if (!float_compared) begin
      ppm = -1;
      near_miss = 0;
    end
    share_ppm.push_back(ppm);
    if (float_compared) begin
      $display(
          "%s: %0d pixels differ from the bit-accurate model, %0d.%04d%% of subpixels within %0d codes of the float64 model (%0d misses)",
          name, exact_miss, ppm / 10000, ppm % 10000, TOLERANCE, near_miss);
    end else begin
      $display("%s: %0d pixels differ from the bit-accurate model, float64 model not compared",
               name, exact_miss);
    end
    if (exact_miss != 0) begin
      $error("%s: %0d pixels differ from the bit-accurate model", name, exact_miss);
      errors++;
    end
    if (gap_miss != 0) begin
      $error("%s: %0d words written outside the frame", name, gap_miss);
      errors++;
    end
    if (float_compared && ppm < SHARE_TARGET_PPM) begin
      $error("%s: share within %0d codes below 99%%", name, TOLERANCE);
      errors++;
    end
  endtask

  // Check the weight sums of the frame
  task automatic check_sums(input string name);
    $display("%s: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d, model emitted %0d",
             name, got_emitted, got_retired, got_late, got_early, got_discard, expected_emitted);
    if (got_emitted !== expected_emitted) begin
      $error("%s: emitted weight %0d, model %0d", name, got_emitted, expected_emitted);
      errors++;
    end
    if (got_retired + got_late + got_early + got_discard !== expected_emitted) begin
      $error("%s: retired, late, early and discarded weight do not add up to the emitted weight",
             name);
      errors++;
    end
    if (drops) begin
      $display("%s: %0d late and %0d early drops counted, %0d late events", name,
               late_pulses - late_base, early_pulses - early_base, late_events - event_base);
      if (got_late == 0 || (got_early == 0 && !late_only) || got_discard !== 0 ||
          late_events == event_base) begin
        $error("%s: expected late drops, early drops unless late only, and no discard", name);
        errors++;
      end
      if (late_pulses - late_base != int'(dut.win_count_late) ||
          early_pulses - early_base != int'(dut.win_count_early)) begin
        $error("%s: counter pulses differ from the window counts %0d and %0d", name,
               dut.win_count_late, dut.win_count_early);
        errors++;
      end
    end else begin
      if (got_retired !== expected_emitted || got_discard !== 0) begin
        $error("%s: weight not all retired", name);
        errors++;
      end
      if (late_pulses != late_base || early_pulses != early_base || late_events != event_base) begin
        $error("%s: %0d late and %0d early drops counted", name, late_pulses - late_base,
               early_pulses - early_base);
        errors++;
      end
    end
  endtask

  // Measure the warp interpolation and render units alone. Every group is taken at once and the
  // retire throttle is held open, so the frame cannot finish and only the emitted weight is checked.
  task automatic run_frontend(input string name);
    $assertoff(0, dut.g_unit[0].u_l1);
    $assertoff(0, dut.g_unit[1].u_l1);
    $assertoff(0, dut.g_unit[2].u_l1);
    $assertoff(0, dut.g_unit[3].u_l1);
    $assertoff(0, dut.u_window);
    force dut.group_ready = '1;
    force dut.win_retire_row = 12'd4000;
    $display("[%0d] %s: groups taken at once and the throttle held open", cycle, name);
    for (int unit = 0; unit < UNITS; unit++) begin
      while (tokens_seen[unit] < view_h) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    $display("%s: emitted %0d, model emitted %0d", name, dut.rs_sum_emitted, expected_emitted);
    if (dut.rs_sum_emitted !== expected_emitted) begin
      $error("%s: emitted weight %0d, model %0d", name, dut.rs_sum_emitted, expected_emitted);
      errors++;
    end
    report_rate(int'(token_cycle[0][view_h-1]) - frame_begin);
    frame_cycles.push_back(int'(token_cycle[0][view_h-1]) - frame_begin);
    frame_names.push_back({name, " front end"});
    share_ppm.push_back(-1);
  endtask

  // One frame from start to done
  task automatic run_case(input string dir, input int index, input int reset_after,
                          input int ready_percent, input int latency_max);
    string name;
    string warp;
    int sums_before;
    name = $sformatf("case %0d", index);
    load_case(dir, index);
    memory.dram.aw_ready_percent = ready_percent;
    memory.dram.w_ready_percent = ready_percent;
    memory.dram.ar_ready_percent = ready_percent;
    memory.dram.r_valid_percent = ready_percent;
    memory.dram.read_latency_max = latency_max;
    memory.dram.write_latency_max = latency_max;
    warp = "absent";
    if (warp_valid) warp = "valid";
    $display("[%0d] %s: warp slot %0d %s, DRAM ready %0d%%, latency up to %0d", cycle, name,
             warp_slot, warp, ready_percent, latency_max);
    late_base   = late_pulses;
    early_base  = early_pulses;
    event_base  = late_events;
    sums_before = sums_count;
    frame_begin = cycle;
    if (full) start_rate();
    pulse_start();
    if (frontend) begin
      run_frontend(name);
      return;
    end
    if (reset_after > 0) begin
      reset_mid_frame(reset_after);
      name = {name, " after reset"};
    end
    wait_done(name);
    frame_cycles.push_back(cycle - frame_begin);
    frame_names.push_back(name);
    $display("[%0d] %s: done after %0d cycles", cycle, name, cycle - frame_begin);
    repeat (4) @(posedge clk);
    if (sums_count != sums_before + 1) begin
      $error("%s: %0d sum loads", name, sums_count - sums_before);
      errors++;
    end
    check_sums(name);
    if (drops) begin
      share_ppm.push_back(-1);
    end else begin
      check_frame(name);
    end
    memory.dram.check_idle();
    if (full) report_rate(cycle - frame_begin);
  endtask

  initial begin
    string dir;
    int fd;
    int cases;
    int reset_after;

    if (!$value$plusargs("build=%s", dir)) dir = "build/unit/render_stage";
    full = $test$plusargs("full");
    frontend = full && $test$plusargs("frontend");
    $display("tb_render_stage: cases from %s", dir);
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    void'($fscanf(fd, "%d", cases));
    $fclose(fd);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < cases; index++) begin
      logic [31:0] words[$];
      read_hex($sformatf("%s/case%0d_ctx.hex", dir, index), words);
      reset_after = int'(words[12]);
      if (full) begin
        // Let the window clear its banks after the reset, so that the band starts at once
        repeat (3 * PANEL_W_MAX * 48 / AMV_WINDOW_BANKS + 64) @(posedge clk);
        run_case(dir, index, reset_after, 90, 12);
        continue;
      end
      case (index % 3)
        0: run_case(dir, index, reset_after, 70, 40);
        1: run_case(dir, index, reset_after, 35, 90);
        default: run_case(dir, index, reset_after, 90, 12);
      endcase
    end

    $display("Cycles per frame:");
    foreach (frame_cycles[i]) begin
      if (share_ppm[i] < 0) begin
        $display("  %s: %0d cycles, not compared with the float64 model", frame_names[i],
                 frame_cycles[i]);
      end else begin
        $display("  %s: %0d cycles, %0d.%04d%% within %0d codes", frame_names[i], frame_cycles[i],
                 share_ppm[i] / 10000, share_ppm[i] % 10000, TOLERANCE);
      end
    end
    memory.dram.report();
    errors += memory.dram.error_count;
    if (cl_rillegal_seen || cl_willegal_seen) begin
      $error("an arbiter reported an illegal request");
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

endmodule
