// Inline frame scheduler testbench
module tb_frame_sched_inline;

  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"

  localparam int SHADOW_WORDS = 31;
  localparam logic [15:0] SHADOW_BASE = 16'h0100;
  localparam int WORD_IN_SIZE = 0;
  localparam int WORD_TAG = 2;
  localparam int WORD_GRID_SIZE = 3;
  localparam int WORD_VIEW_CFG = 15;
  localparam int WORD_PANEL_SIZE = 25;
  localparam int WORD_LATTICE = 27;
  localparam int WORD_SIGMA2_DISP = 28;
  localparam int WORD_OUT_DELAY = 29;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Control wiring
  logic ctrl_enable;
  logic ctrl_stop;
  logic [31:0] wdog_budget;
  logic slot_start;
  logic [AMV_SET_W-1:0] frame_set;
  logic desc_valid;
  logic desc_pop;
  logic [AMV_DESC_REC_W-1:0] desc_data;
  logic sched_idle;
  logic sched_busy;
  logic warp_valid;
  logic [AMV_IRQ_W-1:0] sched_event;
  logic [AMV_IRQ_W-1:0] wdog_event;
  logic [7:0] config_error_code;
  logic cnt_frames_in_inc;
  logic cnt_frames_out_inc;
  logic cnt_deadline_inc;
  logic axi_idle = 1'b1;
  logic vin_sof = 1'b0;
  logic vin_sof_wait = 1'b0;
  logic vin_frame_abort = 1'b0;
  logic vin_frame_allow;
  logic vin_frame_keep;
  bit keep_at_take;

  // Stages
  logic ana_start;
  logic [AMV_SET_W-1:0] ana_set;
  logic [AMV_FRAME_W-1:0] ana_frame;
  logic ana_done = 1'b0;
  logic ana_truncated = 1'b0;
  logic ana_scene_cut = 1'b0;
  logic [1:0] bin_set_busy;
  logic bin_start_allowed;
  logic solve_start;
  logic [AMV_SET_W-1:0] solve_set;
  logic [AMV_FRAME_W-1:0] solve_frame;
  logic [1:0] solve_warp_slot;
  logic [1:0] solve_prev_slot;
  logic solve_prev_valid;
  logic solve_done = 1'b0;
  logic solve_failed = 1'b0;
  logic solve_aborted;
  logic solve_busy;
  logic solve_next_ready;
  logic solve_abort_req;
  logic solve_abort_ack = 1'b0;
  logic render_start;
  logic [AMV_SET_W-1:0] render_set;
  logic [AMV_FRAME_W-1:0] render_frame;
  logic [1:0] render_warp_slot;
  logic render_warp_valid;
  logic render_done = 1'b0;

  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  amv_regs #(
      .INLINE(1)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (psel),
      .apb_penable           (penable),
      .apb_pwrite            (pwrite),
      .apb_paddr             (paddr),
      .apb_pwdata            (pwdata),
      .apb_pstrb             (pstrb),
      .apb_pprot             (3'b000),
      .apb_prdata            (prdata),
      .apb_pready            (pready),
      .apb_pslverr           (pslverr),
      .irq                   (irq),
      .ctrl_enable           (ctrl_enable),
      .ctrl_stop             (ctrl_stop),
      .scratch_base          (),
      .wdog_budget           (wdog_budget),
      .slot_start            (slot_start),
      .frame_set             (frame_set),
      .desc_valid            (desc_valid),
      .desc_pop              (desc_pop),
      .desc_data             (desc_data),
      .prog_wr_en            (),
      .prog_wr_addr          (),
      .prog_wr_data          (),
      .sched_idle            (sched_idle),
      .sched_busy            (sched_busy),
      .sched_warp_valid      (warp_valid),
      .irq_event             (sched_event | wdog_event),
      .axi_err_client        (4'd0),
      .axi_err_write         (1'b0),
      .axi_err_resp          (2'd0),
      .axi_illegal_info      (8'd0),
      .config_error_code     (config_error_code),
      .cnt_frames_in_inc     (cnt_frames_in_inc),
      .cnt_frames_out_inc    (cnt_frames_out_inc),
      .cnt_truncated_inc     (sched_event[AMV_IRQ_TRUNCATED_BIT]),
      .cnt_deadline_inc      (cnt_deadline_inc),
      .cnt_solve_fail_inc    (sched_event[AMV_IRQ_SOLVE_FAIL_BIT]),
      .cnt_scene_cut_inc     (sched_event[AMV_IRQ_SCENE_CUT_BIT]),
      .cnt_out_discard_inc   (1'b0),
      .cnt_underrun_inc      (1'b0),
      .cnt_out_wait_inc      (1'b0),
      .cnt_late_inc          (1'b0),
      .cnt_early_inc         (1'b0),
      .cnt_matches_load      (1'b0),
      .cnt_matches_value     (32'd0),
      .cnt_solve_cycles_load (1'b0),
      .cnt_solve_cycles_value(32'd0),
      .sums_load             (1'b0),
      .sum_emitted           (48'd0),
      .sum_retired           (48'd0),
      .sum_late              (48'd0),
      .sum_early             (48'd0),
      .sum_discard           (48'd0)
  );

  amv_frame_sched #(
      .INLINE(1)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_enable      (ctrl_enable),
      .ctrl_stop        (ctrl_stop),
      .axi_idle         (axi_idle),
      .desc_valid       (desc_valid),
      .desc_data        (desc_data),
      .desc_pop         (desc_pop),
      .vin_sof          (vin_sof),
      .vin_sof_wait     (vin_sof_wait),
      .vin_frame_abort  (vin_frame_abort),
      .vin_frame_allow  (vin_frame_allow),
      .vin_frame_keep   (vin_frame_keep),
      .slot_start       (slot_start),
      .frame_set        (frame_set),
      .ana_start        (ana_start),
      .ana_set          (ana_set),
      .ana_frame        (ana_frame),
      .ana_done         (ana_done),
      .ana_truncated    (ana_truncated),
      .ana_scene_cut    (ana_scene_cut),
      .bin_set_busy     (bin_set_busy),
      .bin_start_allowed(bin_start_allowed),
      .solve_start      (solve_start),
      .solve_set        (solve_set),
      .solve_frame      (solve_frame),
      .solve_warp_slot  (solve_warp_slot),
      .solve_prev_slot  (solve_prev_slot),
      .solve_prev_valid (solve_prev_valid),
      .solve_done       (solve_done),
      .solve_failed     (solve_failed),
      .solve_aborted    (solve_aborted),
      .solve_busy       (solve_busy),
      .solve_next_ready (solve_next_ready),
      .render_start     (render_start),
      .render_set       (render_set),
      .render_frame     (render_frame),
      .render_warp_slot (render_warp_slot),
      .render_warp_valid(render_warp_valid),
      .render_done      (render_done),
      .sched_idle       (sched_idle),
      .sched_busy       (sched_busy),
      .warp_valid       (warp_valid),
      .sched_event      (sched_event),
      .config_error_code(config_error_code),
      .cnt_frames_in_inc(cnt_frames_in_inc),
      .cnt_frames_out_inc(cnt_frames_out_inc)
  );

  amv_watchdog u_watchdog (
      .clk             (clk),
      .rst_n           (rst_n),
      .wdog_budget     (wdog_budget),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_next_ready(solve_next_ready),
      .solve_abort_req (solve_abort_req),
      .solve_abort_ack (solve_abort_ack),
      .solve_aborted   (solve_aborted),
      .cnt_deadline_inc(cnt_deadline_inc),
      .wdog_event      (wdog_event)
  );

  // Stop a hung run
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "frame_sched_inline: watchdog expired");
  end

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      $error("frame_sched_inline: %s is 0x%0h, expected 0x%0h", what, got, want);
      errors++;
    end
  endtask

  // APB transfer
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    int waits;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'd0;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 20) $fatal(1, "frame_sched_inline: no pready at 0x%04h", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;

    // Leave one idle cycle, so that no two assignments to psel meet in one time step
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic err_want = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check($sformatf("pslverr of write 0x%04h", addr), err, err_want);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    apb(1'b0, addr, 32'd0, rdata, err);
    check($sformatf("pslverr of read 0x%04h", addr), err, 0);
  endtask

  // Register sets, identified by the tag in ANA_STEP
  typedef struct {
    logic [31:0] words[SHADOW_WORDS];
    bit valid;
    logic [7:0] code;
  } set_t;

  function automatic set_t make_set(int tag, int view_w, int view_h, int cols, int rows, int views,
                                    logic [7:0] code);
    set_t result;
    foreach (result.words[word]) result.words[word] = (word >= 9 && word <= 13) ? 32'h4000_0000 : 0;
    result.words[WORD_IN_SIZE] = (view_h << 16) | view_w;
    result.words[WORD_TAG] = tag;
    result.words[WORD_GRID_SIZE] = (rows << 16) | cols;
    result.words[WORD_VIEW_CFG] = 32'h2000_0000 | views;
    result.words[WORD_PANEL_SIZE] = (360 << 16) | 640;
    result.words[WORD_LATTICE] = (9 << 12) | (1 << 8) | (3 << 4) | 2;
    result.words[WORD_OUT_DELAY] = 12;
    result.words[WORD_PANEL_SIZE + 1] = 32'h2000_2000;
    result.valid = (code == 0);
    result.code = code;
    return result;
  endfunction

  set_t committed;

  // Set at a given margin, SIGMA2_DISP and lattice
  task automatic add_limit_set(input int tag, input int margin, input int sigma2_disp, input int views,
                               input int step_a, input int step_b, input logic [7:0] code);
    set_t set = make_set(tag, 320, 180, 32, 18, 9, code);
    set.words[WORD_OUT_DELAY] = (margin << 16) | 12;
    set.words[WORD_SIGMA2_DISP] = sigma2_disp;
    set.words[WORD_LATTICE] = (views << 12) | (1 << 8) | (step_b << 4) | step_a;
    set_limits.push_back(set);
  endtask

  task automatic commit_set(input set_t set);
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      write(SHADOW_BASE + 16'(4 * word), set.words[word]);
    end
    write(AMV_REG_COMMIT, 32'h1);
    committed = set;
  endtask

  // Reference model of the inline frame pipeline: slot n analyses and renders frame n and
  // solves frame n-1
  typedef struct {
    bit exists;
    set_t set;
    bit started;
    bit truncated;
    int number;
    bit bin_set;
  } frame_t;

  typedef struct {
    logic [31:0] grid;
    logic [31:0] view;
    int frame;
  } warp_t;

  frame_t frame_a;
  frame_t frame_s;
  warp_t warps[3];
  int newest;
  int render_slot_expected;
  bit newest_valid;
  int writing;
  bit expect_ana;
  bit expect_solve;
  bit expect_render;
  bit seen_ana;
  bit seen_solve;
  bit seen_render;
  bit render_valid_expected;
  bit slot_for_sof = 0;
  int slot_number = 0;
  int expected_slots = 0;
  int expected_deadlines = 0;
  int expected_config_errors = 0;
  int frame_done_events = 0;
  int config_error_events = 0;
  int deadline_events = 0;
  bit solve_long = 1'b0;
  int renders_two_behind = 0;
  int identity_renders = 0;
  bit truncate_next = 1'b0;
  bit solve_running = 1'b0;
  bit ana_cycle_start = 1'b0;
  int sofs_taken = 0;
  int analyses = 0;
  int drops = 0;
  int sof_wait_cycles = 0;
  int abort_delay_max = 0;
  int abort_wait = -1;
  int sof_wait_max = 0;
  bit abort_seen = 1'b0;
  bit solve_deferred = 1'b0;
  bit running_bin_set = 1'b0;
  bit render_running = 1'b0;
  bit render_holds = 1'b0;
  int render_slot = 0;
  int deferred_solves = 0;
  int drain_max = 30;
  int render_cycles_min = 5;
  int render_cycles_max = 60;
  int renders_deferred = 0;
  int renders_cancelled = 0;

  function automatic bit warp_fits(int slot, set_t set);
    return warps[slot].grid == set.words[WORD_GRID_SIZE] && warps[slot].view == set.words[WORD_IN_SIZE];
  endfunction

  always @(posedge clk) begin
    if (rst_n && ana_start) begin
      seen_ana = 1;
      check("analysis expected", expect_ana, 1);
      check("analysis set tag", ana_set[32*WORD_TAG+:32], frame_a.set.words[WORD_TAG]);
      check("analysis frame number", ana_frame[AMV_FRAME_NUMBER_LSB+:8], 8'(frame_a.number));
      check("bin start allowed unless an aborted solve still drains the frame's set", bin_start_allowed,
            !(solve_running && running_bin_set == frame_a.bin_set));
      check("analysis bin set", ana_frame[AMV_FRAME_BIN_SET_BIT], frame_a.bin_set);
      analyses++;
    end
    if (rst_n && ana_start && expect_solve && !solve_deferred) begin
      check("solve starts beside the analysis", solve_start, 1);
      check("solve reads the other bin set", solve_frame[AMV_FRAME_BIN_SET_BIT],
            !ana_frame[AMV_FRAME_BIN_SET_BIT]);
    end
    if (rst_n && solve_start) begin
      check("one solve at a time", solve_running, 0);
      check("solve reads another bin set than the analysis", solve_frame[AMV_FRAME_BIN_SET_BIT],
            !frame_a.bin_set);
      solve_running = 1;
      abort_seen = 0;
      deferred_solves += solve_deferred;
      solve_deferred = 0;
      running_bin_set = solve_frame[AMV_FRAME_BIN_SET_BIT];
    end
    if (rst_n && solve_running && solve_abort_req) abort_seen = 1;
    if (rst_n && (solve_done || solve_aborted)) solve_running = 0;
    if (rst_n && render_start) begin
      check("one render at a time", render_running, 0);
      renders_deferred += !ana_start;
      render_running = 1;
      render_holds = render_warp_valid;
      render_slot = render_warp_slot;
    end
    if (rst_n && render_done) render_running = 0;
    // A render ended early only clears the window, so its warp slot is free again
    if (rst_n && vin_frame_abort && render_running) render_holds = 0;
    if (rst_n && vin_sof) begin
      sofs_taken++;
      drops += !keep_at_take;
      check("frame kept exactly when its analysis started", keep_at_take,
            frame_a.started && slot_for_sof);
      slot_for_sof = 0;
    end
    // The deadline is the next start of frame: the abort is requested within a few cycles
    if (rst_n && vin_sof_wait && solve_running && !solve_abort_req) begin
      abort_wait++;
      if (abort_wait > 4) begin
        check("abort requested at the waiting start of frame", 0, 1);
        abort_wait = -1000000;
      end
    end else if (!vin_sof_wait || !solve_running) begin
      abort_wait = 0;
    end

    if (rst_n && solve_start) begin
      automatic int free_slot = -1;
      seen_solve = 1;
      check("solve expected", expect_solve, 1);
      check("solve set tag", solve_set[32*WORD_TAG+:32], frame_s.set.words[WORD_TAG]);
      check("solve frame number", solve_frame[AMV_FRAME_NUMBER_LSB+:8], 8'(frame_s.number));
      for (int slot = 0; slot < 3 && free_slot < 0; slot++) begin
        if (!(newest_valid && slot == newest) && !(render_running && render_holds && slot == render_slot) &&
            !(expect_render && !seen_render && render_valid_expected && slot == render_slot_expected))
          free_slot = slot;
      end
      check("solve warp slot", solve_warp_slot, free_slot);
      check("solve previous warp valid", solve_prev_valid, newest_valid && warp_fits(newest,
            frame_s.set));
      writing = free_slot;
      warps[free_slot].grid = frame_s.set.words[WORD_GRID_SIZE];
      warps[free_slot].view = frame_s.set.words[WORD_IN_SIZE];
      warps[free_slot].frame = frame_s.number;
    end
    if (rst_n && render_start) begin
      seen_render = 1;
      check("render expected", expect_render, 1);
      check("render set is the frame's own", render_set[32*WORD_TAG+:32], frame_a.set.words[WORD_TAG]);
      check("render frame number", render_frame[AMV_FRAME_NUMBER_LSB+:8], 8'(frame_a.number));
      check("render warp valid", render_warp_valid, render_valid_expected);
      if (!render_valid_expected) identity_renders++;
      if (render_valid_expected) begin
        check("render warp slot", render_warp_slot, render_slot_expected);
        if (warps[render_slot_expected].frame == frame_a.number - 2) renders_two_behind++;
      end
    end
    if (rst_n && vin_frame_abort && expect_render && !seen_render) begin
      expect_render = 0;
      renders_cancelled++;
    end
    if (rst_n && sched_event[AMV_IRQ_FRAME_DONE_BIT]) begin
      frame_done_events++;
      check("analysis started in the slot", seen_ana, expect_ana);
      check("solve started in the slot", seen_solve, expect_solve);
      check("render started in the slot", seen_render, expect_render);
    end
    if (rst_n && sched_event[AMV_IRQ_CONFIG_ERROR_BIT]) begin
      config_error_events++;
      check("configuration error code", config_error_code, frame_a.set.code);
    end
    if (rst_n && wdog_event[AMV_IRQ_DEADLINE_BIT]) deadline_events++;

    // Advance the model at every slot start
    if (rst_n && ana_done && frame_a.started) begin
      frame_a.truncated = ana_truncated;
    end
    if (rst_n && slot_start) begin
      automatic frame_t incoming = '{default: 0};
      check("slot start only for a waiting start of frame", vin_sof_wait, 1);
      check("slot start with no solve running, or one whose abort was requested", !solve_running || abort_seen, 1);
      slot_for_sof = 1;
      incoming.exists = 1;
      incoming.set = committed;
      incoming.number = slot_number;
      incoming.started = committed.valid;
      incoming.bin_set = frame_a.exists ? (frame_a.bin_set ^ (frame_a.started && !frame_a.truncated)) : 0;
      if (!committed.valid) expected_config_errors++;
      slot_number++;
      expected_slots++;
      frame_s = frame_a;
      frame_a = incoming;
      expect_ana = frame_a.started;
      expect_solve = frame_s.exists && frame_s.started && !frame_s.truncated;
      solve_deferred = expect_solve && solve_running;
      expect_render = frame_a.started;
      // The render takes the newest warp at its frame's start, and holds that slot from then on,
      // also while it waits behind the clear of an ended frame
      render_valid_expected = newest_valid && warp_fits(newest, frame_a.set);
      render_slot_expected = newest;
      seen_ana = 0;
      seen_solve = 0;
      seen_render = 0;
    end
  end

  // Analysis of the newest frame started and not yet done
  bit ana_running = 1'b0;
  always @(posedge clk) begin
    if (ana_start) ana_running <= 1'b1;
    else if (ana_done) ana_running <= 1'b0;
  end

  function automatic bit ana_busy_seen();
    return ana_running;
  endfunction

  // Stage models: analysis and render end within the frame, the solve may overrun
  always @(posedge clk) begin
    if (rst_n && ana_start) begin
      fork
        begin
          repeat ($urandom_range(5, 60)) @(posedge clk);
          ana_done <= 1'b1;
          ana_truncated <= truncate_next;
          truncate_next = 1'b0;
          @(posedge clk);
          ana_done <= 1'b0;
          ana_truncated <= 1'b0;
        end
      join_none
    end
    if (rst_n && render_start) begin
      fork
        begin
          repeat ($urandom_range(render_cycles_min, render_cycles_max)) @(posedge clk);
          render_done <= 1'b1;
          @(posedge clk);
          render_done <= 1'b0;
        end
      join_none
    end
    if (rst_n && solve_start) begin
      fork
        begin
          automatic int delay = solve_long ? 100000 : $urandom_range(5, 80);
          automatic int cycle = 0;
          automatic int acked_at = -1;
          forever begin
            if (solve_abort_req && acked_at < 0) acked_at = cycle + $urandom_range(1, drain_max);
            if (cycle == delay) begin
              solve_done <= 1'b1;
              newest = writing;
              newest_valid = 1;
              @(posedge clk);
              break;
            end
            if (cycle == acked_at) begin
              solve_abort_ack <= 1'b1;
              expected_deadlines++;
              @(posedge clk);
              break;
            end
            @(posedge clk);
            cycle++;
          end
          solve_done <= 1'b0;
          solve_abort_ack <= 1'b0;
        end
      join_none
    end
  end

  // Input start of frame every gap cycles, as the stream input presents it: the start of frame
  // waits until it is let in, is taken at that edge and reported in the next cycle
  task automatic frames(input int count, input int gap);
    repeat (count) begin
      int waited = 0;
      vin_sof_wait <= 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!vin_frame_allow);
      sof_wait_cycles += waited;
      if (waited > sof_wait_max) sof_wait_max = waited;
      keep_at_take = vin_frame_keep;
      vin_sof_wait <= 1'b0;
      vin_sof <= 1'b1;
      @(posedge clk);
      vin_sof <= 1'b0;
      repeat (gap - 2) @(posedge clk);
    end
  endtask

  int deadlines_cleared = 0;

  task automatic check_totals(input string phase);
    logic [31:0] value;
    $display("frame_sched_inline: %s, %0d slots, %0d deadlines, %0d configuration errors", phase,
             expected_slots, expected_deadlines, expected_config_errors);
    check("FRAME_DONE events", frame_done_events, expected_slots);
    check("DEADLINE events", deadline_events, expected_deadlines);
    check("CONFIG_ERROR events", config_error_events, expected_config_errors);
    check("every start of frame analysed or dropped", sofs_taken, analyses + drops);
    read(AMV_REG_DESC_STATUS, value);
    check("DESC_STATUS slots started", value[23:16], 8'(expected_slots));
    read(AMV_REG_CNT_DEADLINE, value);
    check("CNT_DEADLINE", value, expected_deadlines);
    read(AMV_REG_IRQ_STATUS, value);
    check("IRQ_STATUS.DEADLINE", value[AMV_IRQ_DEADLINE_BIT], expected_deadlines != deadlines_cleared);
    write(AMV_REG_IRQ_STATUS, 32'(1) << AMV_IRQ_DEADLINE_BIT);
    deadlines_cleared = expected_deadlines;
  endtask

  set_t set_a;
  set_t set_tb;
  set_t set_delay_low;
  set_t set_delay_high;
  set_t set_margin_high;
  set_t set_limits[$];
  set_t set_grid_b;
  set_t set_view_b;

  initial begin
    int slots;
    int deadlines;
    int errors_before;
    logic [31:0] value;

    process::self().srandom(1);
    set_a = make_set(32'hA, 320, 180, 32, 18, 9, 8'd0);
    set_tb = make_set(32'hB, 320, 180, 32, 18, 9, 8'd4);
    set_tb.words[1] = 32'h1;
    set_delay_low = make_set(32'hC, 320, 180, 32, 18, 9, 8'd5);
    set_delay_low.words[WORD_OUT_DELAY] = 9;
    set_delay_high = make_set(32'hD, 320, 180, 32, 18, 9, 8'd5);
    set_delay_high.words[WORD_OUT_DELAY] = 17;
    set_margin_high = make_set(32'hE, 320, 180, 32, 18, 9, 8'd5);
    set_margin_high.words[WORD_OUT_DELAY] = (33 << 16) | 12;

    // Edges of the margin and anti-aliasing limits, from the tables of the interface
    // specification: 20 rows, the largest margin at a delay of 12 lines and a step of 2, N = 9
    // with row step 3 (A 2, B 3) and 0 (A 1, B 0), N = 5 with row step 3 (A 4, B 3) and 1 (A 7,
    // B 13, both taken modulo N)
    add_limit_set(32'h20, 20, 417, 9, 2, 3, 8'd0);
    add_limit_set(32'h21, 21, 417, 9, 2, 3, 8'd5);
    add_limit_set(32'h22, 20, 418, 9, 2, 3, 8'd8);
    add_limit_set(32'h23, 21, 418, 9, 2, 3, 8'd5);
    add_limit_set(32'h24, 8, 348, 9, 1, 0, 8'd0);
    add_limit_set(32'h25, 8, 349, 9, 1, 0, 8'd8);
    add_limit_set(32'h26, 8, 228, 5, 4, 3, 8'd0);
    add_limit_set(32'h27, 8, 229, 5, 4, 3, 8'd8);
    add_limit_set(32'h28, 8, 177, 5, 7, 13, 8'd0);
    add_limit_set(32'h29, 8, 178, 5, 7, 13, 8'd8);
    add_limit_set(32'h2A, 8, 16'hFFFF, 9, 2, 3, 8'd8);
    set_grid_b = make_set(32'hF, 320, 180, 16, 9, 9, 8'd0);
    set_view_b = make_set(32'h10, 256, 144, 32, 18, 9, 8'd0);
    committed = make_set(0, 0, 0, 0, 0, 0, 8'd1);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("frame_sched_inline: start of frame while disabled");
    commit_set(set_a);
    frames(2, 400);
    check("slots while disabled", expected_slots, 0);

    $display("frame_sched_inline: slots at each input start of frame");
    write(AMV_REG_CTRL, 32'h1);
    frames(8, 400);
    repeat (400) @(posedge clk);
    check_totals("steady frames");
    check("no deadline in steady frames", expected_deadlines, 0);
    check("steady frames rendered with the warp of two frames before", renders_two_behind,
          expected_slots - 2);

    // A running frame keeps its set while the shadow copy changes, and so does the next frame
    // when no commit is pending
    $display("frame_sched_inline: shadow write during a frame is not seen by that frame");
    frames(1, 12);
    check("analysis running at the shadow write", ana_start || ana_busy_seen(), 1);
    write(SHADOW_BASE + 16'(4 * WORD_TAG), 32'h77);
    read(AMV_REG_COMMIT, value);
    check("COMMIT after a shadow write with nothing pending", value, 0);
    check("running frame's analysis set after a shadow write", ana_set[32*WORD_TAG+:32],
          frame_a.set.words[WORD_TAG]);
    check("running frame's render set after a shadow write", render_set[32*WORD_TAG+:32],
          frame_a.set.words[WORD_TAG]);
    repeat (388) @(posedge clk);
    frames(2, 400);
    check_totals("shadow write during a frame");

    // Mixed set: a shadow write after the commit withdraws it, and the next slots keep the
    // previous set instead of mixing the new words with the late one
    $display("frame_sched_inline: shadow write after the commit withdraws it");
    for (int word = 0; word < AMV_SHADOW_WORDS; word++) begin
      write(SHADOW_BASE + 16'(4 * word), set_grid_b.words[word]);
    end
    write(AMV_REG_COMMIT, 32'h1);
    read(AMV_REG_COMMIT, value);
    check("COMMIT pending after the commit write", value, 1);
    write(SHADOW_BASE + 16'(4 * WORD_TAG), 32'h78);
    read(AMV_REG_COMMIT, value);
    check("COMMIT withdrawn by the later shadow write", value, 0);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("commit withdrawn");
    check("set after the withdrawn commit", frame_a.set.words[WORD_TAG], set_a.words[WORD_TAG]);
    commit_set(set_a);

    $display("frame_sched_inline: solve overrun aborted at the next start of frame");
    slots = expected_slots;
    solve_long = 1'b1;
    frames(4, 400);
    solve_long = 1'b0;
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("overrun");
    check("deadlines from overruns", expected_deadlines > 0, 1);
    check("slots after overruns", expected_slots - slots, 7);

    // The input does not wait for the drain: the slot starts at once, the next solve after the drain
    $display("frame_sched_inline: solve overrun with a long drain");
    slots = expected_slots;
    sof_wait_max = 0;
    deferred_solves = 0;
    drain_max = 300;
    solve_long = 1'b1;
    frames(4, 400);
    solve_long = 1'b0;
    frames(3, 400);
    drain_max = 30;
    repeat (400) @(posedge clk);
    check_totals("overrun with a long drain");
    check("slots after overruns with a long drain", expected_slots - slots, 7);
    check("solves that waited for a drain", deferred_solves > 0, 1);
    $display("frame_sched_inline: longest wait at a start of frame %0d cycles, %0d solves waited for a drain",
             sof_wait_max, deferred_solves);
    check("start of frame let in within 256 cycles", sof_wait_max <= 256, 1);

    // An early end: the render clears the window on its own while the next slot starts at once,
    // and the next render waits for it. A second early end before that render starts cancels it.
    $display("frame_sched_inline: early ends with a slow render clear");
    slots = expected_slots;
    sof_wait_max = 0;
    render_cycles_max = 60;
    frames(1, 400);
    repeat (3) begin
      render_cycles_min = 600;
      render_cycles_max = 600;
      truncate_next = 1'b1;
      frames(1, 30);
      wait (render_running);
      repeat (10) @(posedge clk);
      vin_frame_abort <= 1'b1;
      @(posedge clk);
      vin_frame_abort <= 1'b0;
      render_cycles_min = 5;
      render_cycles_max = 60;
      truncate_next = 1'b1;
      frames(1, 20);
      vin_frame_abort <= 1'b1;
      @(posedge clk);
      vin_frame_abort <= 1'b0;
      frames(1, 800);
    end
    frames(1, 400);
    repeat (400) @(posedge clk);
    check_totals("early ends");
    $display("frame_sched_inline: longest wait at a start of frame %0d cycles, %0d renders waited, %0d cancelled",
             sof_wait_max, renders_deferred, renders_cancelled);
    check("start of frame let in within 256 cycles after an early end", sof_wait_max <= 256, 1);
    check("renders that waited for a clear", renders_deferred > 0, 1);
    check("renders cancelled by a second early end", renders_cancelled, 3);

    $display("frame_sched_inline: top/bottom packing and output delay range");
    commit_set(set_tb);
    frames(1, 400);
    commit_set(set_delay_low);
    frames(1, 400);
    commit_set(set_delay_high);
    frames(1, 400);
    commit_set(set_margin_high);
    frames(1, 400);
    commit_set(set_a);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("configuration errors");
    check("configuration errors seen", expected_config_errors, 4);

    $display("frame_sched_inline: margin and anti-aliasing limits");
    errors_before = expected_config_errors;
    foreach (set_limits[index]) begin
      commit_set(set_limits[index]);
      frames(1, 400);
    end
    commit_set(set_a);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("margin and anti-aliasing limits");
    check("configuration errors at the limits", expected_config_errors - errors_before, 7);

    $display("frame_sched_inline: truncated frame, not solved, its bin set taken again");
    slots = expected_slots;
    truncate_next = 1'b1;
    frames(1, 400);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("truncated frame");

    $display("frame_sched_inline: grid and view size changes, identity warp until a warp of the new size is complete");
    identity_renders = 0;
    commit_set(set_grid_b);
    frames(4, 400);
    commit_set(set_view_b);
    frames(4, 400);
    commit_set(set_a);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("grid and view size changes");
    check("identity renders after the three size changes", identity_renders, 6);

    $display("frame_sched_inline: stop and start again, frames taken and dropped while stopped");
    solve_long = 1'b1;
    frames(2, 400);
    write(AMV_REG_CTRL, 32'h3);
    solve_long = 1'b0;
    deadlines = expected_deadlines;
    frames(2, 400);
    check("solve aborted at a start of frame after the stop request", expected_deadlines,
          deadlines + 1);
    write(AMV_REG_CTRL, 32'h1);
    frames(3, 400);
    repeat (400) @(posedge clk);
    check_totals("stop and start");
    $display("frame_sched_inline: %0d starts of frame taken, %0d analysed, %0d dropped, %0d cycles waited in all",
             sofs_taken, analyses, drops, sof_wait_cycles);

    $display("frame_sched_inline: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) $fatal(1, "frame_sched_inline: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
