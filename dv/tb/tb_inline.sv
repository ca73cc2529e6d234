// Inline top-level testbench

`timescale 1ns / 1ps

module tb_inline;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_fp.vh"

  localparam realtime EDGE_OFFSET = 0.4;
  localparam logic [31:0] ALL = 32'hFFFF_FFFF;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
  } register_t;

  // Clocks, resets and DUT ports. Half periods are 600 and 594 MHz unless a test changes them.
  realtime clock_half = 0.8335;
  realtime panel_half = 0.842;
  logic clk = 1'b0;
  logic panel_clk = 1'b0;
  logic rst_n = 1'b1;
  logic por_n = 1'b1;
  logic panel_rst_n = 1'b1;

  // Core and panel resets as the block takes them
  `include "dv/amv_reset_taken.svh"
  logic core_rst_n;
  logic panel_taken_rst_n;
  `AMV_RESET_TAKEN(clk, rst_n, core_rst_n, core_rst_stages)
  `AMV_RESET_TAKEN(panel_clk, panel_rst_n, panel_taken_rst_n, panel_rst_stages)

  // Every reset asserted before the first clock edges, assertions held off up to them
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, panel_clk,
                       #(EDGE_OFFSET); por_n = 1'b0; rst_n = 1'b0; panel_rst_n = 1'b0;)

  `include "dv/tb/amv_top_nets.svh"

  logic [31:0] vin_tdata;
  logic vin_tuser;
  logic vin_tlast;
  logic vin_tvalid;
  logic vin_tready;
  logic [31:0] vout_tdata;
  logic vout_tuser;
  logic vout_tlast;
  logic vout_tvalid;
  logic vout_tready;

  // Run state
  string test_name;
  string build_dir;
  longint cycle = 0;
  longint panel_cycle = 0;
  longint timeout_cycles = 400_000;
  bit timeout_given = 1'b0;
  int errors = 0;
  int vin_taken = 0;
  register_t registers[$];

  // Reset bookkeeping for the monitors
  longint release_cycle = -100;
  longint panel_release_cycle = -100;
  longint apb_done_cycle = -1;

  always #(clock_half) clk = ~clk;
  always #(panel_half) panel_clk = ~panel_clk;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge panel_clk) panel_cycle <= panel_cycle + 1;

  amv_inline_top dut (
      .panel_clk(panel_clk),
      .panel_rst_n(panel_rst_n),
      .vin_tdata(vin_tdata),
      .vin_tuser(vin_tuser),
      .vin_tlast(vin_tlast),
      .vin_tvalid(vin_tvalid),
      .vin_tready(vin_tready),
      .vout_tdata(vout_tdata),
      .vout_tuser(vout_tuser),
      .vout_tlast(vout_tlast),
      .vout_tvalid(vout_tvalid),
      .vout_tready(vout_tready),
      `include "dv/tb/amv_top_connections.svh"
  );

  `include "dv/tb/amv_top_models.svh"

  amv_axis_source #(
      .NAME("vin")
  ) source (
      .clk(clk),
      .rst_n(core_rst_n),
      .tdata(vin_tdata),
      .tuser(vin_tuser),
      .tlast(vin_tlast),
      .tvalid(vin_tvalid),
      .tready(vin_tready)
  );

  amv_axis_sink #(
      .NAME("vout")
  ) sink (
      .clk(panel_clk),
      .rst_n(panel_taken_rst_n),
      .tdata(vout_tdata),
      .tuser(vout_tuser),
      .tlast(vout_tlast),
      .tvalid(vout_tvalid),
      .tready(vout_tready)
  );

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $fatal(1, "tb: watchdog expired after %0d cycles in test %s, %0d input pixels taken, %0d panel pixels, vin_tvalid %b vin_tready %b",
             cycle, test_name, vin_taken, sink.pixels_received, vin_tvalid, vin_tready);
    end
  end

  function automatic void fail(input string text);
    $error("tb: %s", text);
    errors++;
  endfunction

  // Ports closed in their own reset. Edge k after a reset input rises sees
  // cycle == release + k - 1, and edge 3 is the first that may see a transfer.
  always @(posedge rst_n) release_cycle = cycle;
  always @(posedge panel_rst_n) panel_release_cycle = panel_cycle;

  always @(posedge clk) begin
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) apb_done_cycle = cycle;
    if (vin_tvalid === 1'b1 && vin_tready === 1'b1) vin_taken++;
    if (por_n === 1'b1 && (core_rst_n === 1'b0 || cycle - release_cycle <= 1)) begin
      if (apb_pready !== 1'b0)
        fail($sformatf("apb_pready is %b inside the core reset", apb_pready));
      if (vin_tready !== 1'b0)
        fail($sformatf("vin_tready is %b inside the core reset", vin_tready));
    end
    if (por_n === 1'b1 && rst_n === 1'b1 && cycle - release_cycle == 2 && vin_tready !== 1'b0) begin
      fail($sformatf("vin_tready is %b in the first cycle after the core reset", vin_tready));
    end
  end

  always @(posedge panel_clk) begin
    if (vout_tvalid !== 1'b0 && (panel_taken_rst_n === 1'b0 || panel_cycle - panel_release_cycle <= 1)) begin
      fail($sformatf("vout_tvalid is %b inside the panel reset", vout_tvalid));
    end
  end

  // Register map with the reset values of the inline build
  function automatic void add_register(input logic [15:0] addr, input logic [31:0] reset);
    register_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    registers.push_back(entry);
  endfunction

  function automatic void build_register_map();
    registers.delete();
    add_register(AMV_REG_ID, AMV_ID_VALUE);
    add_register(AMV_REG_BUILD, 32'h1 << AMV_BUILD_INLINE_BIT);
    for (logic [15:0] addr = AMV_REG_CTRL; addr <= AMV_REG_WDOG_BUDGET; addr += 4) begin
      add_register(addr, addr == AMV_REG_STATUS ? 32'h1 : 32'h0);
    end
    for (logic [15:0] addr = AMV_REG_DESC_IN_LO; addr <= AMV_REG_DESC_STATUS; addr += 4) begin
      if (addr != AMV_REG_DESC_PUSH) add_register(addr, 32'h0);
    end
    for (logic [15:0] addr = AMV_REG_SHADOW_FIRST; addr <= AMV_REG_ZERO_CODE; addr += 4) begin
      add_register(addr,
                   (addr >= AMV_REG_LAMBDA_T && addr <= AMV_REG_ANCHOR) ? AMV_FP_ZERO : 32'h0);
    end
    for (logic [15:0] addr = AMV_REG_CNT_FRAMES_IN; addr <= AMV_REG_CNT_OUT_WAIT; addr += 4) begin
      add_register(addr, 32'h0);
    end
    for (logic [15:0] addr = AMV_REG_SUM_EMITTED_LO; addr <= AMV_REG_CNT_EARLY; addr += 4) begin
      add_register(addr, 32'h0);
    end
  endfunction

  // Register access helpers
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    apb.write_expect(addr, data, 4'hF, 1'b0);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] data);
    apb.read_expect(addr, data, ALL, 1'b0);
  endtask

  task automatic check_reset_values(input string what);
    int errors_before = apb.error_count;
    foreach (registers[i]) apb.read_expect(registers[i].addr, registers[i].reset, ALL, 1'b0);
    if (apb.error_count != errors_before) begin
      fail($sformatf(
           "%s: %0d registers off their reset values", what, apb.error_count - errors_before));
    end
    if (irq !== 1'b0) fail($sformatf("%s: irq is %b", what, irq));
  endtask

  // Resets. Inputs change between clock edges, as they would from an asynchronous source.
  task automatic power_on_reset(input int cycles);
    @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b0;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b1;
    rst_n = 1'b1;
    panel_rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Release the core reset and return right behind edge 1 after the release
  task automatic core_reset(input int cycles);
    #(EDGE_OFFSET);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(EDGE_OFFSET);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic panel_reset(input int cycles);
    @(posedge panel_clk);
    #(EDGE_OFFSET);
    panel_rst_n = 1'b0;
    repeat (cycles) @(posedge panel_clk);
    #(EDGE_OFFSET);
    panel_rst_n = 1'b1;
    @(posedge panel_clk);
  endtask

  // Pixels without a start of frame, which the input takes and drops between frames
  task automatic send_lines(input int lines, input int width);
    // Drive behind the clock edge, so that a caller returning on the edge cannot have the first
    // pixel sampled in that time step and again at the next edge
    @(posedge clk);
    #(EDGE_OFFSET);
    for (int line = 0; line < lines; line++) begin
      for (int x = 0; x < width; x++)
      source.send_pixel(32'(line * width + x), 1'b0, x == width - 1);
    end
    source.idle(0);
  endtask

  // Values that a panel reset must leave alone
  task automatic write_settings();
    reg_write(AMV_REG_IRQ_ENABLE, 32'h3FF);
    reg_write(AMV_REG_WDOG_BUDGET, 32'h0012_3456);
    reg_write(AMV_REG_OUT_DELAY, 32'h0008_000C);
    reg_write(AMV_REG_PANEL_SIZE, {4'd0, 12'd360, 4'd0, 12'd640});
  endtask

  task automatic check_settings(input string what);
    int errors_before = apb.error_count;
    reg_expect(AMV_REG_IRQ_ENABLE, 32'h3FF);
    reg_expect(AMV_REG_WDOG_BUDGET, 32'h0012_3456);
    reg_expect(AMV_REG_OUT_DELAY, 32'h0008_000C);
    reg_expect(AMV_REG_PANEL_SIZE, {4'd0, 12'd360, 4'd0, 12'd640});
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0);
    reg_expect(AMV_REG_CNT_OUT_DISCARD, 32'h0);
    reg_expect(AMV_REG_CNT_UNDERRUN, 32'h0);
    if (apb.error_count != errors_before) fail($sformatf("%s: registers changed", what));
    if (irq !== 1'b0) fail($sformatf("%s: irq is %b", what, irq));
  endtask

  //----------------------------------------------------------------------------
  // Tests

  task automatic test_reg_reset();
    int taken_before;
    $display("reg_reset: reading %0d registers", registers.size());
    check_reset_values("after power-on reset");
    $display("reg_reset: input lines between frames are taken");
    taken_before = vin_taken;
    send_lines(4, 32);
    if (vin_taken - taken_before != 128) begin
      fail($sformatf("%0d of 128 input pixels taken", vin_taken - taken_before));
    end
  endtask

  // Panel reset alone with input traffic and APB accesses, then an output cycle right after it
  task automatic test_panel_reset();
    int taken_before;
    write_settings();
    for (int round = 0; round < 3; round++) begin
      $display("panel_reset: round %0d, reset for %0d panel cycles in mid-traffic", round,
               4 + 20 * round);
      taken_before = vin_taken;
      fork
        send_lines(6, 48);
        begin
          repeat (40) @(posedge clk);
          panel_reset(4 + 20 * round);
          @(posedge panel_clk);
          #(EDGE_OFFSET / 2);
          if (vout_tvalid !== 1'b0 || vout_tready !== 1'b1) begin
            fail($sformatf(
                 "first panel cycle after the reset: vout_tvalid %b, vout_tready %b",
                 vout_tvalid,
                 vout_tready
                 ));
          end
        end
        begin
          repeat (50) @(posedge clk);
          reg_expect(AMV_REG_ID, AMV_ID_VALUE);
          reg_write(AMV_REG_SCRATCH_LO, 32'h0000_5000 * (round + 1));
          reg_expect(AMV_REG_SCRATCH_LO, 32'h0000_5000 * (round + 1));
        end
      join
      if (vin_taken - taken_before != 6 * 48) begin
        fail(
            $sformatf(
            "%0d of %0d input pixels taken across the panel reset", vin_taken - taken_before, 6 * 48
            ));
      end
      check_settings($sformatf("panel reset %0d", round));
    end
  endtask

  // Core reset alone with a pixel waiting and an APB read in progress
  task automatic test_core_reset();
    logic [31:0] data;
    logic slverr;
    int taken_before;
    longint reset_release;
    write_settings();

    $display("core_reset: reset during an APB read, with input pixels waiting");
    taken_before = vin_taken;
    fork
      send_lines(3, 40);
      apb.read(AMV_REG_ID, data, slverr);
      begin
        // Drop the reset input in the read's setup phase, so that the reset takes effect two
        // edges later, in its access phase
        fork
          begin
            repeat (3) @(posedge clk);
            #(EDGE_OFFSET / 2);
            if (!(apb_psel && apb_penable)) fail("APB read not in its access phase at the reset");
          end
          begin
            @(posedge clk);
            core_reset(12);
          end
        join
        reset_release = release_cycle;
      end
    join
    if (slverr !== 1'b1 || data !== 32'h0) begin
      fail($sformatf("interrupted APB read returned 0x%h with pslverr %b", data, slverr));
    end
    if (vin_taken - taken_before != 120)
      fail($sformatf("%0d of 120 pixels taken", vin_taken - taken_before));
    if (vout_tvalid !== 1'b0) fail("vout_tvalid after the core reset");
    check_reset_values("after the core reset");

    $display("core_reset: read in the first cycle after the reset, pixel waiting");
    fork
      send_lines(2, 40);
      begin
        repeat (10) @(posedge clk);
        core_reset(3);
        apb.read(AMV_REG_BUILD, data, slverr);
        if (slverr !== 1'b0 || data !== 32'h1) begin
          fail($sformatf("first read after the reset returned 0x%h with pslverr %b", data, slverr));
        end
      end
    join
    check_reset_values("after the second core reset");
  endtask

  //----------------------------------------------------------------------------
  // Video tests, with expected files from dv/tb/gen_inline.py in the build folder

  localparam logic [31:0] ENABLE = 32'h1 << AMV_CTRL_ENABLE_BIT;
  localparam logic [31:0] PENDING = 32'h1;
  localparam logic [31:0] WARP_VALID = 32'h1 << AMV_STATUS_WARP_VALID_BIT;
  localparam logic [31:0] TRUNCATED_BIT = 32'h1 << AMV_IRQ_TRUNCATED_BIT;
  localparam logic [31:0] CONFIG_ERROR_BIT = 32'h1 << AMV_IRQ_CONFIG_ERROR_BIT;
  localparam int CODE_TOLERANCE = 2;
  localparam real SUBPIXEL_SHARE = 99.0;
  localparam int MISS_REPORT = 20;

  typedef enum int {
    PACE_LINES,
    PACE_GAPS,
    PACE_FULL
  } pacing_t;

  typedef struct {
    int input_frame;
    int cut_line;
    int cut_pixel;
    string name;
    int rows_max;
    longint emitted;
  } frame_plan_t;

  typedef struct {
    longint emitted;
    longint retired;
    longint late;
    longint early;
    longint discarded;
    longint count_late;
    longint count_early;
    longint out_wait;
  } sums_t;

  typedef struct {
    string kind;
    int line;
    int value;
  } fault_t;

  typedef struct {
    int frame;
    int line;
    string access;
    logic [15:0] addr;
    logic [31:0] value;
  } frame_access_t;

  longint meta_values[string];
  frame_plan_t plans[$];
  fault_t faults[int];
  frame_access_t frame_accesses[$];
  pacing_t pacing = PACE_LINES;
  bit check_line_rate = 1'b0;
  logic [31:0] input_pixels[$];

  // Input side bookkeeping
  longint vin_sof_cycle[$];
  realtime vin_sof_time[$];
  int vin_lines = 0;
  int vin_lines_at_vout_sof[$];
  realtime vout_sof_time[$];
  logic vin_first_valid = 1'bx;
  logic vin_first_taken = 1'bx;
  longint vin_first_offset = -1;

  // Output frames as the panel port delivers them
  logic [31:0] out_pixels[int][$];
  int out_frames = 0;
  int out_rows[int];
  int out_flag_errors[int];
  bit out_closed[int];
  int out_pixels_in_row = 0;
  bit vout_offered = 1'b0;
  bit keep_pixels = 1'b1;
  longint vout_transfers = 0;

  // Rows of an output frame compared with the model, all when negative
  int compare_rows_limit = -1;

  function automatic longint meta(input string key);
    if (!meta_values.exists(key)) begin
      fail($sformatf("meta.txt has no %s", key));
      return 0;
    end
    return meta_values[key];
  endfunction

  function automatic int open_file(input string name);
    int fd = $fopen({build_dir, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s, which dv/tb/gen_inline.py writes", build_dir, name));
    return fd;
  endfunction

  // Next line that is neither empty nor a comment
  function automatic bit next_line(input int fd, output string line);
    while ($fgets(line, fd) != 0) begin
      if (line.len() > 1 && line.substr(0, 1) != "//") return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void read_words(input string name, ref logic [31:0] words[$]);
    int fd;
    string line;
    logic [31:0] value;
    words.delete();
    fd = open_file(name);
    if (fd == 0) return;
    while (next_line(fd, line)) if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    $fclose(fd);
  endfunction

  function automatic void load_meta();
    int fd;
    string key;
    longint value;
    fd = open_file("meta.txt");
    if (fd != 0) begin
      while ($fscanf(fd, "%s %d", key, value) == 2) meta_values[key] = value;
      $fclose(fd);
    end
  endfunction

  function automatic void load_plan();
    int fd;
    string key;
    string line;
    longint value;
    frame_plan_t plan;
    load_meta();
    sink.strict = 1'b0;
    fd = open_file("frames.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%d %d %d %s %d %d", plan.input_frame, plan.cut_line, plan.cut_pixel,
                    plan.name, plan.rows_max, plan.emitted) == 6) begin
          plans.push_back(plan);
        end
      end
      $fclose(fd);
    end
    $display("video: %0d frames planned, delay %0d lines, margin %0d rows", plans.size(),
             meta("delay"), meta("margin"));
    load_faults();
  endfunction

  // Stream faults and register accesses during input frames
  function automatic void load_faults();
    int fd;
    string line;
    int frame;
    fault_t fault;
    frame_access_t access;
    fd = open_file("faults.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%d %s %d %d", frame, fault.kind, fault.line, fault.value) == 4) begin
          faults[frame] = fault;
        end
      end
      $fclose(fd);
    end
    fd = open_file("writes.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%d %d %s %h %h", access.frame, access.line, access.access, access.addr,
                    access.value) == 5) begin
          frame_accesses.push_back(access);
        end
      end
      $fclose(fd);
    end
    if (faults.size() != 0 || frame_accesses.size() != 0) begin
      $display("video: %0d stream faults, %0d register accesses during frames", faults.size(),
               frame_accesses.size());
    end
  endfunction

  function automatic int frame_width(input int index);
    string key = $sformatf("view_w_%0d", index);
    return meta_values.exists(key) ? int'(meta_values[key]) : int'(meta("view_w"));
  endfunction

  function automatic int frame_height(input int index);
    string key = $sformatf("view_h_%0d", index);
    return meta_values.exists(key) ? int'(meta_values[key]) : int'(meta("view_h"));
  endfunction

  // A frame of another height keeps the frame rate with its own line period and blanking
  function automatic longint frame_line_period(input int index);
    string key = $sformatf("line_period_%0d", index);
    return meta_values.exists(key) ? meta_values[key] : meta("line_period");
  endfunction

  function automatic int frame_blank_lines(input int index);
    string key = $sformatf("blank_lines_%0d", index);
    return meta_values.exists(key) ? int'(meta_values[key]) : int'(meta("blank_lines"));
  endfunction

  // A frame that the input flags as truncated, by its own fault or by a late start of frame
  function automatic bit flagged(input int index);
    return faults.exists(index) && faults[index].kind != "extra_line";
  endfunction

  // Record input starts of frame and count the lines since the last one
  always @(posedge clk) begin
    if (vin_tvalid === 1'b1 && vin_tready === 1'b1) begin
      if (vin_tuser === 1'b1) begin
        vin_sof_cycle.push_back(cycle);
        vin_sof_time.push_back($realtime);
        vin_lines = 0;
      end
      if (vin_tlast === 1'b1) vin_lines++;
    end

    // Edge 3 after the release samples the first cycle after the reset
    if (release_cycle > 0 && cycle - release_cycle == 2) vin_first_offset = -1;
    if (vin_first_offset < 0 && release_cycle > 0 && cycle - release_cycle >= 2
        && vin_tvalid === 1'b1 && vin_tready === 1'b1) begin
      vin_first_offset = cycle - release_cycle;
    end
    if (release_cycle > 0 && cycle - release_cycle == 2) begin
      vin_first_valid = vin_tvalid;
      vin_first_taken = vin_tvalid === 1'b1 && vin_tready === 1'b1;
    end
  end

  // vin_tready while a pixel is offered. An account opens in the cycle in which a pixel with
  // vin_tuser is first offered and closes when its frame has all its lines, at the next start of
  // frame or at a reset. An early start of frame that follows one with no complete line since is
  // two in a row and adds to the same account. The hold at the start of frame ends once the first
  // VIN_START_PIXELS pixels of the frame are taken, which fill the port register and the stream
  // buffer, and is checked at every start of frame whose stimulus keeps the specification's
  // conditions. The early bound covers the whole account.
  localparam longint VIN_LOW_EARLY_MAX = 4096;
  localparam longint VIN_LOW_SOF_MAX = 16;
  localparam int VIN_START_PIXELS = 8;

  int vin_offers = 0;
  bit vin_user_waiting = 1'b0;
  bit vin_open = 1'b0;
  bit vin_early = 1'b0;
  bit vin_line0_done = 1'b0;
  int vin_frame = -1;
  int vin_frame_lines = 0;
  int vin_frame_height = 0;
  longint vin_low_total = 0;
  longint vin_low_run = 0;
  longint vin_low_longest = 0;
  longint vin_sof_hold = 0;
  longint vin_hold[int];
  longint vin_low[int];
  longint vin_longest[int];
  longint vin_early_worst = -1;
  bit vin_start_open = 1'b0;
  int vin_start_pixels = 0;
  longint vin_start_low = 0;
  string vin_kind = "";
  longint vin_start[int];
  int vin_late_solve_sof = -1;

  // Kind of the start of frame of input frame index, from the stimulus. A sink slower than the
  // panel or an input without blanking may hold the previous output frame past the next start of
  // frame, so those starts are reported only.
  function automatic string vin_sof_kind(input int index, input bit early);
    if (early) return "early";
    if (pacing == PACE_FULL || sink.ready_percent < 100) return "unchecked";
    if (index == vin_late_solve_sof) return "solve running";
    if (index > 0 && meta_values.size() != 0
        && (frame_width(index) != frame_width(index - 1) || frame_height(index) != frame_height(index - 1)
            || flagged(index - 1))) begin
      return "after a size change or a truncated frame";
    end
    return "normal";
  endfunction

  function automatic void vin_start_close();
    vin_start[vin_frame] = vin_start_low;
    $display("vin: input frame %0d (%s start of frame): tready low %0d cycles until %0d pixels were taken",
             vin_frame, vin_kind, vin_start_low, vin_start_pixels);
    vin_start_open = 1'b0;
  endfunction

  function automatic void vin_close(input string why);
    if (vin_start_open) vin_start_close();
    vin_hold[vin_frame] = vin_sof_hold;
    vin_low[vin_frame] = vin_low_total;
    vin_longest[vin_frame] = vin_low_longest;
    $display("vin: input frame %0d%s: tready low %0d cycles in all, longest %0d, %0d at its start of frame; %s",
             vin_frame, vin_early ? " (early start of frame)" : "", vin_low_total, vin_low_longest,
             vin_sof_hold, why);
    if (vin_early && vin_low_total > vin_early_worst) vin_early_worst = vin_low_total;
    vin_open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (core_rst_n !== 1'b1 || por_n !== 1'b1) begin
      if (vin_open) vin_close("reset");
      vin_user_waiting = 1'b0;
      vin_frame_lines = 0;
      vin_frame_height = 0;
    end else if (vin_tvalid === 1'b1) begin
      // Open an account at the first offer of a start of frame
      if (vin_tuser === 1'b1 && !vin_user_waiting) begin
        automatic bit early = vin_frame_height != 0 && vin_frame_lines < vin_frame_height;
        automatic bit in_a_row = early && vin_open && vin_early && vin_frame_lines == 0;
        vin_user_waiting = 1'b1;
        if (vin_open && !in_a_row) vin_close(early ? "ended early" : "next start of frame");
        if (!in_a_row) begin
          vin_early = early;
          vin_low_total = 0;
          vin_low_longest = 0;
          vin_sof_hold = 0;
        end
        vin_open = 1'b1;
        vin_line0_done = 1'b0;
        vin_low_run = 0;
        vin_frame = vin_offers;
        vin_kind = vin_sof_kind(vin_offers, vin_early);
        vin_start_open = 1'b1;
        vin_start_pixels = 0;
        vin_start_low = 0;
        vin_frame_lines = 0;
        vin_frame_height = meta_values.size() != 0 ? frame_height(vin_offers) : 0;
        vin_offers++;
      end

      // Count the cycles with tready low
      if (vin_open) begin
        if (vin_tready !== 1'b1) begin
          vin_low_total++;
          vin_low_run++;
          if (vin_low_run > vin_low_longest) vin_low_longest = vin_low_run;
          if (!vin_line0_done) vin_sof_hold++;

          // Fail as soon as the bound is passed, so that a long hold shows before the frame ends
          if (vin_early && vin_low_total == VIN_LOW_EARLY_MAX + 1) begin
            fail($sformatf("input frame %0d: vin_tready low more than %0d cycles after an early start of frame",
                           vin_frame, VIN_LOW_EARLY_MAX));
          end
          if (vin_start_open) begin
            vin_start_low++;
            if (vin_kind != "early" && vin_kind != "unchecked" && vin_start_low == VIN_LOW_SOF_MAX + 1) begin
              fail($sformatf("input frame %0d: vin_tready low more than %0d cycles at its %s start of frame",
                             vin_frame, VIN_LOW_SOF_MAX, vin_kind));
            end
          end
        end else begin
          vin_low_run = 0;
          if (vin_start_open) begin
            vin_start_pixels++;
            if (vin_start_pixels == VIN_START_PIXELS) vin_start_close();
          end
        end
      end

      // Follow lines and pixels as they are taken
      if (vin_tready === 1'b1) begin
        if (vin_tuser === 1'b1) vin_user_waiting = 1'b0;
        if (vin_tlast === 1'b1 && vin_frame_height != 0) begin
          vin_frame_lines++;
          if (vin_open && !vin_line0_done) begin
            vin_hold[vin_frame] = vin_sof_hold;
            $display("vin: input frame %0d: tready low %0d cycles up to the end of line 0", vin_frame, vin_sof_hold);
          end
          vin_line0_done = 1'b1;
          if (vin_open && vin_frame_lines == vin_frame_height) vin_close("frame complete");
        end
      end
    end
  end

  // Collect output frames, split at each start of frame, and count their rows
  always @(posedge panel_clk) begin
    if (panel_taken_rst_n !== 1'b1) begin
      vout_offered <= 1'b0;
    end else begin
      if (vout_tvalid === 1'b1 && vout_tuser === 1'b1 && !vout_offered) begin
        vout_sof_time.push_back($realtime);
        vin_lines_at_vout_sof.push_back(vin_lines);
      end
      vout_offered <= vout_tvalid === 1'b1 && !(vout_tready === 1'b1);
      if (vout_tvalid === 1'b1 && vout_tready === 1'b1) begin
        vout_transfers++;
        if (vout_tuser === 1'b1) begin
          if (out_frames > 0) out_closed[out_frames-1] = 1'b1;
          out_frames++;
          out_rows[out_frames-1] = 0;
          out_flag_errors[out_frames-1] = 0;
          out_pixels_in_row = 0;
        end
        if (out_frames > 0 && !out_closed.exists(out_frames - 1)) begin
          automatic int frame = out_frames - 1;
          if (keep_pixels) out_pixels[frame].push_back(vout_tdata);
          out_pixels_in_row++;
          if ((out_pixels_in_row == meta("panel_w")) != (vout_tlast === 1'b1)) begin
            out_flag_errors[frame]++;
          end
          if (vout_tlast === 1'b1 || out_pixels_in_row == meta("panel_w")) begin
            out_rows[frame]++;
            out_pixels_in_row = 0;
            if (out_rows[frame] == meta("panel_h")) out_closed[frame] = 1'b1;
          end
        end else begin
          fail($sformatf("panel pixel 0x%h outside an output frame", vout_tdata));
        end
      end
    end
  end

  // Scratch base, microcode, shadow set and commit, then enable
  task automatic video_configure();
    int fd;
    string line;
    logic [15:0] offset;
    logic [31:0] value;
    logic [39:0] scratch = 40'(meta("scratch"));

    reg_write(AMV_REG_SCRATCH_LO, scratch[31:0]);
    reg_write(AMV_REG_SCRATCH_HI, {24'd0, scratch[39:32]});
    fd = open_file("program.hex");
    if (fd != 0) begin
      logic [63:0] instruction;
      int index = 0;
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%h", instruction) == 1) begin
          reg_write(AMV_PROG_BASE + 16'(8 * index), instruction[31:0]);
          reg_write(AMV_PROG_BASE + 16'(8 * index + 4), instruction[63:32]);
          index++;
        end
      end
      $fclose(fd);
    end
    fd = open_file("registers.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%h %h", offset, value) == 2) reg_write(offset, value);
      end
      $fclose(fd);
    end
    reg_write(AMV_REG_COMMIT, PENDING);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
    reg_write(AMV_REG_CTRL, ENABLE);
    $display("video: program, scratch base and shadow set written, block enabled");
  endtask

  // Wait until a cycle count, or return at once when it has passed
  task automatic wait_until(input longint target);
    while (cycle < target) @(posedge clk);
  endtask

  // Send input frame index, or lines first_line .. last_line - 1 of it without a start of frame.
  // A cut line stops the frame before pixel cut_pixel of that line, with no end of line.
  task automatic send_input(input int index, input int first_line, input int last_line,
                            input int cut_line, input int cut_pixel);
    int width = 2 * frame_width(index);
    longint period = frame_line_period(index);
    longint line_start;
    int held = 0;
    bit cut = 1'b0;
    if (first_line == 0) read_words($sformatf("in_%0d.hex", index), input_pixels);
    if (input_pixels.size() < last_line * width) begin
      fail($sformatf("input frame %0d holds %0d pixels, %0d needed", index, input_pixels.size(),
                     last_line * width));
      return;
    end
    source.valid_percent = pacing == PACE_GAPS ? 60 : 100;
    source.max_gap = 3;
    for (int line = first_line; line < last_line; line++) begin
      line_start = cycle;

      // Drive behind the clock edge. The waits before a line return on the edge, and a pixel
      // driven in that time step can be sampled in the same edge and taken twice.
      #(EDGE_OFFSET);
      for (int x = 0; x < width; x++) begin
        if (line == cut_line && x == cut_pixel) begin
          $display("video: input frame %0d cut at line %0d pixel %0d", index, line, x);
          cut = 1'b1;
          break;
        end
        source.send_pixel(input_pixels[line*width+x], line == 0 && x == 0, x == width - 1);
      end
      if (cut) break;
      if (line % 45 == 0) $display("video: input frame %0d line %0d sent at cycle %0d", index, line, cycle);

      // Count lines that the input held past their period. Line 0 may wait for the slot start.
      if (pacing != PACE_FULL && line > 0 && cycle - line_start > period) held++;
      if (pacing != PACE_FULL) begin
        source.idle(0);
        wait_until(line_start + period);
      end
    end
    source.idle(0);
    if (check_line_rate && held != 0) begin
      fail($sformatf("input frame %0d: %0d lines held longer than their period of %0d cycles", index,
                     held, period));
    end
  endtask

  // Vertical blanking after complete input frame index
  task automatic blank_lines(input int index);
    if (pacing != PACE_FULL) repeat (frame_blank_lines(index) * frame_line_period(index)) @(posedge clk);
  endtask

  task automatic read_sum(input logic [15:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 16'h4, high);
    value = longint'({high[15:0], low});
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb.read(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read of 0x%h answered with pslverr", addr));
  endtask

  task automatic read_sums(output sums_t sums);
    logic [31:0] value;
    read_sum(AMV_REG_SUM_EMITTED_LO, sums.emitted);
    read_sum(AMV_REG_SUM_RETIRED_LO, sums.retired);
    read_sum(AMV_REG_SUM_LATE_LO, sums.late);
    read_sum(AMV_REG_SUM_EARLY_LO, sums.early);
    read_sum(AMV_REG_SUM_DISCARD_LO, sums.discarded);
    reg_read(AMV_REG_CNT_LATE, value);
    sums.count_late = value;
    reg_read(AMV_REG_CNT_EARLY, value);
    sums.count_early = value;
    reg_read(AMV_REG_CNT_OUT_WAIT, value);
    sums.out_wait = value;
  endtask

  // Wait for output frame number frame to close, polling in core cycles
  task automatic wait_output(input int frame, input longint max_cycles, output bit closed);
    longint start = cycle;
    closed = 1'b0;
    while (cycle - start < max_cycles) begin
      if (out_closed.exists(frame)) begin
        closed = 1'b1;
        return;
      end
      repeat (100) @(posedge clk);
    end
    fail($sformatf("output frame %0d not complete after %0d cycles (%0d output frames started, %0d panel pixels, %0d input frames started, %0d input pixels)",
                   frame, max_cycles, out_frames, vout_transfers, vin_sof_cycle.size(), vin_taken));
  endtask

  // Output frame against the bit-accurate model, subpixels against float64
  task automatic check_frame(input int frame, input frame_plan_t plan, input bit whole_rows_only);
    logic [31:0] expected[$];
    logic [31:0] reference[$];
    int width = int'(meta("panel_w"));
    int height = int'(meta("panel_h"));
    int rows = out_rows.exists(frame) ? out_rows[frame] : 0;
    int pixels = out_pixels.exists(frame) ? out_pixels[frame].size() : 0;
    int wrong = 0;
    int near = 0;
    int misses = 0;
    real share;

    read_words({"out_", plan.name, ".hex"}, expected);
    read_words({"float_", plan.name, ".hex"}, reference);
    if (expected.size() != width * height || reference.size() != width * height) begin
      fail($sformatf("expected files of %s hold %0d and %0d pixels", plan.name, expected.size(),
                     reference.size()));
      return;
    end
    if (whole_rows_only) pixels = rows * width;
    if (compare_rows_limit >= 0 && pixels > compare_rows_limit * width) pixels = compare_rows_limit * width;
    if (plan.cut_line < 0 && !whole_rows_only && rows != height) begin
      fail($sformatf("output frame %0d has %0d rows, expected %0d", frame, rows, height));
    end
    if (plan.cut_line >= 0 && rows > plan.rows_max) begin
      fail($sformatf("truncated output frame %0d has %0d rows, at most %0d can be complete", frame,
                     rows, plan.rows_max));
    end
    if (out_flag_errors.exists(frame) && out_flag_errors[frame] != 0) begin
      fail($sformatf("output frame %0d: %0d pixels with tlast misplaced", frame, out_flag_errors[frame]));
    end
    for (int index = 0; index < pixels; index++) begin
      logic [31:0] got = out_pixels[frame][index];
      if (got !== expected[index]) begin
        if (wrong < 8) begin
          $display("video: output frame %0d pixel (%0d, %0d) is 0x%h, model 0x%h", frame,
                   index % width, index / width, got, expected[index]);
        end
        wrong++;
      end
      for (int channel = 0; channel < 3; channel++) begin
        int code = int'(got[10*(2-channel)+:10]);
        int model = int'(reference[index][10*(2-channel)+:10]);
        if (code - model <= CODE_TOLERANCE && model - code <= CODE_TOLERANCE) begin
          near++;
        end else begin
          if (misses < MISS_REPORT) begin
            $display("video: miss in frame %0d: row %0d subpixel %0d is %0d, float64 %0d", frame,
                     index / width, 3 * (index % width) + channel, code, model);
          end
          misses++;
        end
      end
    end
    share = pixels == 0 ? 0.0 : 100.0 * real'(near) / real'(3 * pixels);
    $display("video: output frame %0d (%s): %0d rows, %0d pixels wrong, %.3f%% of subpixels within %0d codes of float64, %0d misses",
             frame, plan.name, rows, wrong, share, CODE_TOLERANCE, misses);
    if (wrong != 0) fail($sformatf("%0d pixels of output frame %0d differ from the model", wrong, frame));
    if (pixels != 0 && share < SUBPIXEL_SHARE) begin
      fail($sformatf("output frame %0d: %.3f%% of subpixels within %0d codes", frame, share,
                     CODE_TOLERANCE));
    end
  endtask

  // Weight sums of one output frame and the drop counters since the last frame
  task automatic check_sums(input int frame, input frame_plan_t plan, input sums_t previous,
                            output sums_t current, input bit expect_no_wait);
    read_sums(current);
    $display("video: frame %0d weight: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d; CNT_LATE +%0d, CNT_EARLY +%0d, CNT_OUT_WAIT +%0d",
             frame, current.emitted, current.retired, current.late, current.early, current.discarded,
             current.count_late - previous.count_late, current.count_early - previous.count_early,
             current.out_wait - previous.out_wait);
    if (current.emitted != current.retired + current.late + current.early + current.discarded) begin
      fail($sformatf("frame %0d: weight sums do not add up", frame));
    end
    if (current.late != 0 || current.count_late != previous.count_late) fail($sformatf("frame %0d: late splats", frame));
    if (current.early != 0 || current.count_early != previous.count_early) fail($sformatf("frame %0d: early splats", frame));
    if (plan.cut_line < 0) begin
      if (current.emitted != plan.emitted) begin
        fail($sformatf("frame %0d: emitted weight %0d, model %0d", frame, current.emitted, plan.emitted));
      end
      if (current.discarded != 0) fail($sformatf("frame %0d: weight discarded in a complete frame", frame));
    end
    if (expect_no_wait && current.out_wait != previous.out_wait) begin
      fail($sformatf("frame %0d: CNT_OUT_WAIT rose by %0d", frame, current.out_wait - previous.out_wait));
    end
  endtask

  // Output delay of output frame frame in input lines, at the ports
  task automatic check_delay(input int frame, input int input_frame);
    real lines;
    real period = 2.0 * clock_half * real'(frame_line_period(input_frame));
    if (vout_sof_time.size() <= frame || vin_sof_time.size() <= input_frame) begin
      fail($sformatf("no output start of frame %0d to measure", frame));
      return;
    end
    lines = (vout_sof_time[frame] - vin_sof_time[input_frame]) / period;
    $display("video: output frame %0d starts %.2f input lines after its input start of frame, %0d lines received (delay %0d)",
             frame, lines, vin_lines_at_vout_sof[frame], meta("delay"));
    if (vin_lines_at_vout_sof[frame] != meta("delay")) begin
      fail($sformatf("output frame %0d started with %0d input lines received, OUT_DELAY is %0d",
                     frame, vin_lines_at_vout_sof[frame], meta("delay")));
    end
  endtask

  // A watchdog given on the command line wins over the test's own
  function automatic void set_timeout(input longint value);
    if (!timeout_given) timeout_cycles = value;
  endfunction

  // Longest input frame period with blanking
  function automatic longint frame_cycles();
    longint longest = (meta("view_h") + meta("blank_lines")) * meta("line_period");
    int frames = meta_values.exists("frames") ? int'(meta_values["frames"]) : 0;
    for (int index = 0; index < frames; index++) begin
      longint period = (frame_height(index) + frame_blank_lines(index)) * frame_line_period(index);
      if (period > longest) longest = period;
    end
    return longest;
  endfunction

  // Send every planned frame, then check each output frame as it closes
  task automatic run_frames(input bit measure_delay, input bit expect_no_wait);
    sums_t previous;
    sums_t current;
    bit closed;
    int errors_before = errors + apb.error_count;
    set_timeout(cycle + (plans.size() + 1) * 3 * frame_cycles());
    read_sums(previous);
    fork
      begin
        fork
          foreach (plans[i]) begin
            automatic int index = plans[i].input_frame;
            automatic bit faulted = faults.exists(index) && faults[index].kind != "flagged";
            if (faulted) send_faulty(index, faults[index]);
            else send_input(index, 0, frame_height(index), plans[i].cut_line, plans[i].cut_pixel);
            if (plans[i].cut_line < 0 || faulted) blank_lines(index);
          end
          run_frame_accesses(vin_sof_cycle.size());
        join_none
        foreach (plans[i]) begin
          wait_output(i, 3 * frame_cycles(), closed);
          if (!closed) break;

          // A cut frame closes with the next output start of frame, after its discard has ended
          repeat (200) @(posedge clk);
          check_frame(i, plans[i], 1'b0);
          check_sums(i, plans[i], previous, current, expect_no_wait && plans[i].cut_line < 0);
          if (faults.size() != 0) check_truncation(i, current);
          if (measure_delay) check_delay(i, i);
          previous = current;
        end

        // Stop the input when an output frame is missing, since it may never be taken
        if (errors + apb.error_count != errors_before) disable fork;
        else wait fork;
      end
    join
  endtask

  task automatic video_setup();
    load_plan();
    sink.strict = 1'b0;
    video_configure();
  endtask

  task automatic check_counters(input int frames_in, input int truncated);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'(truncated));
    reg_expect(AMV_REG_CNT_DEADLINE, 32'h0);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'(frames_in));
  endtask

  task automatic test_frames();
    video_setup();
    check_line_rate = 1'b1;
    run_frames(1'b0, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  // A sink slower than the output may hold the input, so the line rate is not checked
  task automatic test_sink_random();
    sink.ready_percent = 70;
    video_setup();
    run_frames(1'b0, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  task automatic test_delay();
    load_plan();
    sink.pace_period = int'(meta("panel_period"));
    sink.pace_pixels = int'(meta("panel_w"));
    video_configure();
    check_line_rate = 1'b1;
    run_frames(1'b1, 1'b1);
    check_counters(plans.size(), 0);
  endtask

  task automatic test_input_gaps();
    pacing = PACE_GAPS;
    video_setup();
    check_line_rate = 1'b1;
    run_frames(1'b0, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  task automatic test_full_rate();
    pacing = PACE_FULL;
    video_setup();
    run_frames(1'b0, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  task automatic test_early_sof();
    load_plan();
    sink.pace_period = int'(meta("panel_period"));
    sink.pace_pixels = int'(meta("panel_w"));
    video_configure();
    check_line_rate = 1'b1;
    run_frames(1'b0, 1'b1);
    check_counters(plans.size(), 1);
    apb.read_expect(AMV_REG_IRQ_STATUS, TRUNCATED_BIT, TRUNCATED_BIT, 1'b0);
  endtask

  // Early start of frame right after a line end, then a frame whose delay is measured at the ports
  task automatic test_early_end();
    load_plan();
    sink.pace_period = int'(meta("panel_period"));
    sink.pace_pixels = int'(meta("panel_w"));
    video_configure();
    check_line_rate = 1'b1;
    run_frames(1'b1, 1'b1);
    check_counters(plans.size(), 1);
  endtask

  // Core reset in mid-frame with video flowing, an APB read and a pixel in the first cycle after
  // Send one whole frame and check its output frame and weight sums against the model
  task automatic send_checked_frame(input frame_plan_t plan, input int height);
    sums_t previous;
    sums_t current;
    bit closed;
    read_sums(previous);
    fork
      send_input(plan.input_frame, 0, height, -1, -1);
      begin
        wait_output(out_frames, 3 * frame_cycles(), closed);
        if (closed) begin
          repeat (200) @(posedge clk);
          check_frame(out_frames - 1, plan, 1'b0);
          check_sums(out_frames - 1, plan, previous, current, 1'b0);
        end
      end
    join
  endtask

  task automatic test_core_reset_video();
    int reset_line;
    int height;
    logic [31:0] data;
    logic slverr;
    int rows_before;
    video_setup();
    reset_line = int'(meta("delay")) + 20;
    height = int'(meta("view_h"));
    set_timeout(5 * frame_cycles());

    $display("core_reset_video: frame 0 up to line %0d, output flowing", reset_line);
    send_input(plans[0].input_frame, 0, reset_line, -1, -1);
    rows_before = out_rows.exists(0) ? out_rows[0] : 0;
    if (rows_before == 0) fail("no output row before the core reset");
    fork
      send_input(plans[0].input_frame, reset_line, height, -1, -1);
      begin
        repeat (200) @(posedge clk);
        core_reset(12);
        apb.read(AMV_REG_ID, data, slverr);
        if (slverr !== 1'b0 || data !== AMV_ID_VALUE) begin
          fail($sformatf("read in the first cycle after the reset returned 0x%h with pslverr %b", data, slverr));
        end
      end
    join
    $display("core_reset_video: input valid %b and taken %b in the first cycle after the reset, first pixel taken at edge %0d after the release",
             vin_first_valid, vin_first_taken, vin_first_offset + 1);
    // The stream input's ready is low in the first cycle after the reset and rises at its end
    if (vin_first_valid !== 1'b1 || vin_first_taken !== 1'b0 || vin_first_offset != 3) begin
      fail("the input pixel offered in the first cycle after the reset was not taken in the second");
    end
    check_reset_values("after the core reset");
    blank_lines(plans[0].input_frame);

    $display("core_reset_video: configured again, frame 1 renders with no warp");
    video_configure();
    send_checked_frame(plans[1], height);
    check_frame(0, plans[0], 1'b1);
    check_counters(1, 0);
  endtask

  // Panel reset in mid-frame with video flowing, output resuming at the next frame
  task automatic test_panel_reset_video();
    int reset_line;
    int height;
    sums_t previous;
    sums_t current;
    bit closed;
    logic [31:0] discarded;
    longint transfers;
    video_setup();
    reset_line = int'(meta("delay")) + 20;
    height = int'(meta("view_h"));
    set_timeout(5 * frame_cycles());
    read_sums(previous);

    $display("panel_reset_video: frame 0 up to line %0d, then a panel reset", reset_line);
    send_input(plans[0].input_frame, 0, reset_line, -1, -1);
    fork
      send_input(plans[0].input_frame, reset_line, height, -1, -1);
      begin
        repeat (100) @(posedge clk);
        panel_reset(20);
        @(posedge panel_clk);
        #(EDGE_OFFSET / 2);
        if (vout_tvalid !== 1'b0 || vout_tready !== 1'b1) begin
          fail($sformatf("first panel cycle after the reset: vout_tvalid %b, vout_tready %b",
                         vout_tvalid, vout_tready));
        end
        transfers = vout_transfers;
        reg_expect(AMV_REG_ID, AMV_ID_VALUE);
      end
    join
    if (vout_transfers != transfers) fail("panel pixels after the panel reset before the next frame");
    reg_read(AMV_REG_CNT_OUT_DISCARD, discarded);
    $display("panel_reset_video: CNT_OUT_DISCARD %0d after frame 0", discarded);
    if (discarded == 0) fail("no output pixel discarded after the panel reset");
    blank_lines(plans[0].input_frame);

    fork
      send_input(plans[1].input_frame, 0, height, -1, -1);
      begin
        wait_output(1, 3 * frame_cycles(), closed);
        if (closed) begin
          repeat (200) @(posedge clk);
          check_frame(1, plans[1], 1'b0);
          check_sums(1, plans[1], previous, current, 1'b0);
        end
      end
    join
    check_frame(0, plans[0], 1'b1);
    check_counters(2, 0);
  endtask

  // Refuse input frame index sent with one register out of range
  task automatic config_error_frame(input int index, input string what, input logic [15:0] addr,
                                    input logic [31:0] value, input int code, output bit taken);
    logic [31:0] restore;
    logic [31:0] frames_in;
    logic [31:0] info;
    logic [31:0] status;
    int starts;
    longint transfers = vout_transfers;
    reg_read(addr, restore);
    reg_read(AMV_REG_CNT_FRAMES_IN, frames_in);
    reg_write(addr, value);
    reg_write(AMV_REG_COMMIT, PENDING);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
    taken = 1'b0;
    starts = vin_sof_cycle.size();
    fork
      send_input(index, 0, int'(meta("view_h")), -1, -1);
      repeat (3 * frame_cycles()) @(posedge clk);
    join_any

    // A start of frame that is not taken stays presented, as the stream rules require
    disable fork;
    if (vin_sof_cycle.size() == starts) begin
      fail($sformatf("%s: the start of frame was not taken in %0d cycles", what, 3 * frame_cycles()));
      return;
    end
    source.idle(0);
    taken = 1'b1;
    repeat (2000) @(posedge clk);
    reg_read(AMV_REG_ERROR_INFO, info);
    reg_read(AMV_REG_STATUS, status);
    $display("config_error: %s gives code %0d, STATUS 0x%h", what, info[15:8], status);
    if (info[15:8] != 8'(code)) fail($sformatf("%s: ERROR_INFO code %0d, expected %0d", what, info[15:8], code));
    apb.read_expect(AMV_REG_IRQ_STATUS, CONFIG_ERROR_BIT, CONFIG_ERROR_BIT, 1'b0);
    reg_expect(AMV_REG_CNT_FRAMES_IN, frames_in);
    if (vout_transfers != transfers) fail($sformatf("%s: panel pixels from a frame that did not start", what));
    reg_write(addr, restore);
  endtask

  task automatic test_config_error();
    int delay;
    int margin;
    bit taken;
    pacing = PACE_FULL;
    video_setup();
    delay = int'(meta("delay"));
    margin = int'(meta("margin"));
    set_timeout(16 * frame_cycles());
    config_error_frame(0, "delay below the range", AMV_REG_OUT_DELAY,
                       32'(meta("delay_low")) | 32'(margin) << 16, AMV_CFG_DELAY, taken);
    if (taken) begin
      config_error_frame(0, "delay above the range", AMV_REG_OUT_DELAY,
                         32'(meta("delay_high")) | 32'(margin) << 16, AMV_CFG_DELAY, taken);
    end
    if (taken) begin
      config_error_frame(0, "margin above 23 rows", AMV_REG_OUT_DELAY,
                         32'(delay) | 32'(meta("margin_high")) << 16, AMV_CFG_DELAY, taken);
    end

    // The smallest margin that the token rule refuses at the set's delay and step
    if (taken) begin
      longint step_y = meta("step_y");
      longint grain = 4096;
      longint margin_wait;
      for (int bit_index = 11; bit_index >= 0; bit_index--) begin
        if (step_y[bit_index]) grain = longint'(1) << bit_index;
      end
      margin_wait = ((delay - 2) * step_y + grain) / 4096;
      if (margin_wait <= 23) begin
        config_error_frame(0, $sformatf("margin %0d at which granted rows would wait", margin_wait),
                           AMV_REG_OUT_DELAY, 32'(delay) | 32'(margin_wait) << 16, AMV_CFG_DELAY, taken);
      end
    end
    if (taken) begin
      config_error_frame(0, "panel step 0x6B20 across", AMV_REG_PANEL_STEP,
                         32'(meta("step_y")) << 16 | 32'h6B20, AMV_CFG_PANEL_STEP, taken);
    end
    if (taken) config_error_frame(0, "top/bottom input", AMV_REG_IN_FORMAT, 32'h5, AMV_CFG_PACKING, taken);
    if (taken) begin
      config_error_frame(0, "SIGMA2_DISP one above the limit", AMV_REG_SIGMA2_DISP,
                         32'(meta("sigma2_high")), int'(meta("code_sigma2_high")), taken);
    end

    // Both checks fail and the lower code is reported
    if (taken) begin
      logic [31:0] sigma2_disp;
      reg_read(AMV_REG_SIGMA2_DISP, sigma2_disp);
      reg_write(AMV_REG_SIGMA2_DISP, 32'(meta("sigma2_high")));
      config_error_frame(0, "SIGMA2_DISP above the limit and margin above 23 rows", AMV_REG_OUT_DELAY,
                         32'(delay) | 32'(meta("margin_high")) << 16, int'(meta("code_sigma2_margin")), taken);
      reg_write(AMV_REG_SIGMA2_DISP, sigma2_disp);
    end
  endtask

  // Refused frames interleaved with rendered ones: each refused frame changes one register of the
  // set and is checked as in config_error, and the set is committed again before the next frame
  task automatic test_limits();
    int fd;
    string line;
    logic [15:0] refused_addr[int];
    logic [31:0] refused_value[int];
    int refused_code[int];
    logic [15:0] addr;
    logic [31:0] value;
    int code;
    int index;
    int rendered = 0;
    bit taken;
    video_setup();
    set_timeout(cycle + 16 * frame_cycles());
    fd = open_file("refused.txt");
    if (fd != 0) begin
      while (next_line(fd, line)) begin
        if ($sscanf(line, "%d %h %h %d", index, addr, value, code) == 4) begin
          refused_addr[index] = addr;
          refused_value[index] = value;
          refused_code[index] = code;
        end
      end
      $fclose(fd);
    end
    if (refused_code.size() == 0 || plans.size() == 0) fail("limits: no refused or no rendered frame planned");

    for (int frame = 0; frame < int'(meta("frames")); frame++) begin
      if (refused_code.exists(frame)) begin
        pacing = PACE_FULL;
        config_error_frame(frame, $sformatf("input frame %0d", frame), refused_addr[frame],
                           refused_value[frame], refused_code[frame], taken);
        if (!taken) return;
        reg_write(AMV_REG_COMMIT, PENDING);
        reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);

        // The refused frame's slot still solves the frame before it, so let it end first
        poll_status(32'h1 << AMV_STATUS_IDLE_BIT, 4 * frame_cycles(), $sformatf("STATUS.IDLE after input frame %0d", frame));
        pacing = PACE_LINES;
      end else begin
        if (rendered >= plans.size() || plans[rendered].input_frame != frame) begin
          fail($sformatf("limits: input frame %0d is neither refused nor planned", frame));
          return;
        end
        $display("limits: input frame %0d with the valid set, rendered against the model", frame);
        send_checked_frame(plans[rendered], frame_height(frame));
        apb.read_expect(AMV_REG_IRQ_STATUS, 32'h0, CONFIG_ERROR_BIT, 1'b0);
        blank_lines(frame);
        rendered++;
      end
    end
    if (rendered != plans.size()) fail($sformatf("limits: %0d of %0d planned frames rendered", rendered, plans.size()));
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'(plans.size()));
    reg_expect(AMV_REG_CNT_DEADLINE, 32'h0);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0);
  endtask

  //----------------------------------------------------------------------------
  // Input faults, deadline, scene cut, shadow set, resolution change and power-on reset

  localparam logic [31:0] DEADLINE_BIT = 32'h1 << AMV_IRQ_DEADLINE_BIT;
  localparam logic [31:0] SCENE_CUT_BIT = 32'h1 << AMV_IRQ_SCENE_CUT_BIT;
  localparam logic [31:0] IDLE = 32'h1 << AMV_STATUS_IDLE_BIT;
  localparam int WARP_ROWS = 112;
  localparam logic [31:0] FAULT_FILL = 32'h2AAA_AAAA;

  // Send a whole input frame with one stream fault: a line longer or shorter than 2W, a line
  // without its end of line, or extra lines after the last one
  task automatic send_faulty(input int index, input fault_t fault);
    int width = 2 * frame_width(index);
    int height = frame_height(index);
    int lines = height + (fault.kind == "extra_line" ? fault.value : 0);
    longint period = frame_line_period(index);
    longint line_start;
    read_words($sformatf("in_%0d.hex", index), input_pixels);
    if (input_pixels.size() != width * height) begin
      fail($sformatf("input frame %0d holds %0d pixels, %0d needed", index, input_pixels.size(),
                     width * height));
      return;
    end
    source.valid_percent = 100;
    $display("video: input frame %0d with fault %s at line %0d, value %0d", index, fault.kind,
             fault.line, fault.value);
    for (int line = 0; line < lines; line++) begin
      int length = width;
      int row = line < height ? line : height - 1;
      line_start = cycle;
      #(EDGE_OFFSET);
      if (line == fault.line && fault.kind == "long") length = width + fault.value;
      if (line == fault.line && fault.kind == "short") length = fault.value;
      for (int x = 0; x < length; x++) begin
        logic [31:0] data = x < width ? input_pixels[row*width+x] : FAULT_FILL;
        logic last = x == length - 1 && !(fault.kind == "no_tlast" && line == fault.line);
        source.send_pixel(data, line == 0 && x == 0, last);
      end
      if (line % 45 == 0 || line >= height) begin
        $display("video: input frame %0d line %0d sent at cycle %0d", index, line, cycle);
      end
      source.idle(0);
      wait_until(line_start + period);
    end
    source.idle(0);
  endtask

  // Register writes and reads at input lines of the planned frames, frame counted from sof_base
  task automatic run_frame_accesses(input int sof_base);
    foreach (frame_accesses[k]) begin
      frame_access_t access = frame_accesses[k];
      while (!(vin_sof_cycle.size() > sof_base + access.frame
               && (vin_sof_cycle.size() > sof_base + access.frame + 1 || vin_lines >= access.line))) begin
        @(posedge clk);
      end
      $display("video: input frame %0d line %0d: %s 0x%h, value 0x%h", access.frame, vin_lines,
               access.access == "w" ? "write" : "read", access.addr, access.value);
      if (access.access == "w") reg_write(access.addr, access.value);
      else reg_expect(access.addr, access.value);
    end
  endtask

  // Truncation count after output frame frame. The count of a frame may follow its output, which
  // can close before its slot finishes, so the frame before it must be counted by then, and the
  // next one at most.
  task automatic check_truncation(input int frame, input sums_t current);
    logic [31:0] count;
    int low = 0;
    int high = 0;
    for (int k = 0; k < plans.size() && k <= frame + 1; k++) begin
      if (flagged(plans[k].input_frame) || plans[k].cut_line >= 0) begin
        if (k < frame) low++;
        high++;
      end
    end
    reg_read(AMV_REG_CNT_TRUNCATED, count);
    $display("video: CNT_TRUNCATED %0d after output frame %0d, expected %0d to %0d", count, frame,
             low, high);
    if (count < low || count > high) begin
      fail($sformatf("CNT_TRUNCATED is %0d after output frame %0d, expected %0d to %0d", count,
                     frame, low, high));
    end
    if (plans[frame].cut_line >= 0 && current.discarded == 0) begin
      fail($sformatf("output frame %0d ended early with no weight discarded", frame));
    end
  endtask

  function automatic int truncated_frames();
    int count = 0;
    foreach (plans[i]) count += flagged(plans[i].input_frame) || plans[i].cut_line >= 0;
    return count;
  endfunction

  // Warps of warps.txt, word by word in the DRAM model, once every solve has ended
  task automatic check_warps();
    int fd;
    string line;
    string name;
    int slot;
    int count = 0;
    int cols = int'(meta("grid_cols"));
    int rows = int'(meta("grid_rows"));
    logic [39:0] scratch = 40'(meta("scratch"));
    poll_status(IDLE, 2 * frame_cycles(), "STATUS.IDLE before the warp check");
    fd = open_file("warps.txt");
    if (fd == 0) return;
    while (next_line(fd, line)) begin
      logic [31:0] expected[$];
      int wrong = 0;
      if ($sscanf(line, "%s %d", name, slot) != 2) continue;
      count++;
      read_words({"warp_", name, ".hex"}, expected);
      if (expected.size() != 4 * cols * rows) begin
        fail($sformatf("warp_%s.hex holds %0d words", name, expected.size()));
        continue;
      end
      for (int problem = 0; problem < 4; problem++) begin
        for (int column = 0; column < cols; column++) begin
          for (int row = 0; row < rows; row++) begin
            logic [39:0] address = scratch + AMV_SCR_WARP + AMV_SCR_WARP_SLOT * 40'(slot)
                + AMV_SCR_WARP_PROBLEM * 40'(problem) + 40'(4 * (WARP_ROWS * column + row));
            logic [31:0] got = dram.read32(address);
            logic [31:0] model = expected[(problem*cols+column)*rows+row];
            if (got !== model) begin
              if (wrong < 8) begin
                $display("video: warp %s problem %0d vertex (%0d, %0d) at 0x%h is 0x%h, model 0x%h",
                         name, problem, column, row, address, got, model);
              end
              wrong++;
            end
          end
        end
      end
      $display("video: warp %s in slot %0d: %0d of %0d words differ from the model", name, slot,
               wrong, expected.size());
      if (wrong != 0) fail($sformatf("warp %s in slot %0d differs from the model", name, slot));
    end
    $fclose(fd);
    if (count == 0) fail("warps.txt names no warp");
  endtask

  task automatic check_event(input string what, input logic [15:0] counter, input int count,
                             input logic [31:0] bit_mask);
    reg_expect(counter, 32'(count));
    apb.read_expect(AMV_REG_IRQ_STATUS, count != 0 ? bit_mask : 32'h0, bit_mask, 1'b0);
    $display("%s: counter and interrupt bit checked, %0d expected", what, count);
  endtask

  // Long line, short line, missing end of line and a late start of frame, each in its own frame
  task automatic test_inline_errors();
    video_setup();
    run_frames(1'b0, 1'b0);
    poll_status(IDLE, 2 * frame_cycles(), "STATUS.IDLE after the last frame");
    check_counters(plans.size(), truncated_frames());
    check_event("inline_errors", AMV_REG_CNT_TRUNCATED, truncated_frames(), TRUNCATED_BIT);
  endtask

  // The solve of frame 1 runs against a small budget and is aborted; frame 3 renders with the
  // warp of frame 0 and the solve of frame 2 completes
  task automatic test_deadline();
    video_setup();
    run_frames(1'b0, 1'b0);
    check_warps();
    check_event("deadline", AMV_REG_CNT_DEADLINE, 1, DEADLINE_BIT);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'h0);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'(plans.size()));
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
  endtask

  //----------------------------------------------------------------------------
  // Deadline at a start of frame, reached behind a busy memory

  localparam int SOF_BUSY_FRAME = 2;
  localparam int SOF_BUSY_LATENCY_MIN = 2000;
  localparam int SOF_BUSY_LATENCY_MAX = 4000;
  localparam int SOF_BUSY_R_VALID_PERCENT = 1;
  localparam int SOF_BUSY_AR_READY_PERCENT = 10;
  localparam int SOF_PORT_PIXELS = 2;

  function automatic bit solver_read_id(input logic [3:0] id);
    return id >= AMV_RID_SOLVER0 && id <= AMV_RID_FEED_WARP;
  endfunction

  function automatic bit solver_write_id(input logic [3:0] id);
    return id >= AMV_WID_SOLVER0 && id <= AMV_WID_WARP1;
  endfunction

  // Count solver transactions open on the port
  int solver_open = 0;
  always @(posedge clk) begin
    if (por_n !== 1'b1) begin
      solver_open <= 0;
    end else begin
      automatic int opened = int'(axi_arvalid === 1'b1 && axi_arready === 1'b1 && solver_read_id(axi_arid))
          + int'(axi_awvalid === 1'b1 && axi_awready === 1'b1 && solver_write_id(axi_awid));
      automatic int closed = int'(axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1
                                  && solver_read_id(axi_rid))
          + int'(axi_bvalid === 1'b1 && axi_bready === 1'b1 && solver_write_id(axi_bid));
      solver_open <= solver_open + opened - closed;
    end
  end

  // Follow one start of frame through its hold at the port: the pixels taken before tready
  // falls, the first pixel taken after, and the first cycle with no solver transaction open
  int sof_seen = 0;
  int hold_sof = -1;
  int hold_pixels = 0;
  int hold_open_at_sof = 0;
  longint hold_sof_cycle = -1;
  longint hold_low_cycle = -1;
  longint hold_drained_cycle = -1;
  longint hold_release_cycle = -1;
  longint irq_rise_cycle = -1;
  logic irq_last = 1'b0;
  always @(posedge clk) begin
    if (vin_tvalid === 1'b1 && vin_tready === 1'b1 && vin_tuser === 1'b1) begin
      if (sof_seen == hold_sof) begin
        hold_sof_cycle = cycle;
        hold_open_at_sof = solver_open;
      end
      sof_seen++;
    end
    if (hold_sof_cycle >= 0 && hold_release_cycle < 0) begin
      if (vin_tvalid === 1'b1 && vin_tready === 1'b1) begin
        if (hold_low_cycle >= 0) hold_release_cycle = cycle;
        else hold_pixels++;
      end else if (vin_tready !== 1'b1 && hold_low_cycle < 0) begin
        hold_low_cycle = cycle;
      end
    end

    // The drain may end after the input takes pixels again
    if (hold_sof_cycle >= 0 && solver_open == 0 && hold_drained_cycle < 0) hold_drained_cycle = cycle;
    if (irq === 1'b1 && irq_last !== 1'b1 && irq_rise_cycle < 0) irq_rise_cycle = cycle;
    irq_last = irq;
  end

  // Slow the DRAM model's reads, as a memory shared with a busy master would be
  int saved_read_latency_min;
  int saved_read_latency_max;
  int saved_r_valid_percent;
  int saved_ar_ready_percent;

  task automatic memory_busy();
    saved_read_latency_min = dram.read_latency_min;
    saved_read_latency_max = dram.read_latency_max;
    saved_r_valid_percent = dram.r_valid_percent;
    saved_ar_ready_percent = dram.ar_ready_percent;
    dram.read_latency_min = SOF_BUSY_LATENCY_MIN;
    dram.read_latency_max = SOF_BUSY_LATENCY_MAX;
    dram.r_valid_percent = SOF_BUSY_R_VALID_PERCENT;
    dram.ar_ready_percent = SOF_BUSY_AR_READY_PERCENT;
  endtask

  task automatic memory_free();
    dram.read_latency_min = saved_read_latency_min;
    dram.read_latency_max = saved_read_latency_max;
    dram.r_valid_percent = saved_r_valid_percent;
    dram.ar_ready_percent = saved_ar_ready_percent;
  endtask

  function automatic int slots_started(input logic [31:0] desc_status);
    return int'(desc_status[23:16]);
  endfunction

  // Make the memory busy from the start of frame 2 until frame 3 is taken, and check the abort
  // that this start of frame makes
  task automatic watch_deadline_sof(input int sof_base, input int slots_base);
    longint limit = 2 * frame_cycles();
    longint start;
    logic [31:0] desc_status;
    logic [31:0] irq_status;
    logic [31:0] solve_cycles;
    hold_sof = sof_base + SOF_BUSY_FRAME + 1;

    while (sof_seen <= sof_base + SOF_BUSY_FRAME) @(posedge clk);
    memory_busy();
    $display("deadline_sof: input frame %0d started at cycle %0d; reads now wait %0d to %0d cycles, %0d%% of read beats and %0d%% of read addresses go through",
             SOF_BUSY_FRAME, cycle, SOF_BUSY_LATENCY_MIN, SOF_BUSY_LATENCY_MAX, SOF_BUSY_R_VALID_PERCENT,
             SOF_BUSY_AR_READY_PERCENT);

    // Free the memory once the next start of frame is taken
    start = cycle;
    while (hold_sof_cycle < 0 && cycle - start < limit) @(posedge clk);
    memory_free();
    if (hold_sof_cycle < 0) begin
      fail($sformatf("input frame %0d not taken at the port within %0d cycles", SOF_BUSY_FRAME + 1, limit));
      return;
    end
    $display("deadline_sof: start of frame %0d taken at the port at cycle %0d with %0d solver transactions open; memory free again",
             SOF_BUSY_FRAME + 1, hold_sof_cycle, hold_open_at_sof);
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);
    $display("deadline_sof: CNT_SOLVE_CYCLES %0d, the last complete solve", solve_cycles);

    // Wait for the drain of the aborted solve and for its interrupt
    while ((hold_drained_cycle < 0 || irq_rise_cycle < 0) && cycle - hold_sof_cycle < limit) @(posedge clk);
    $display("deadline_sof: %0d pixels taken at the port with the start of frame, tready low at cycle %0d, input taken again at cycle %0d, solver drained at cycle %0d, irq rose at cycle %0d",
             hold_pixels, hold_low_cycle, hold_release_cycle, hold_drained_cycle, irq_rise_cycle);

    // Check the abort and the drain
    if (hold_open_at_sof == 0) begin
      fail("no solver transaction open at the start of frame, so the busy memory did not keep the solve running");
    end
    if (hold_pixels > SOF_PORT_PIXELS && hold_low_cycle >= 0) begin
      fail($sformatf("%0d pixels taken at the port before tready fell, at most %0d", hold_pixels, SOF_PORT_PIXELS));
    end
    if (irq_rise_cycle >= 0 && irq_rise_cycle <= hold_sof_cycle) begin
      fail($sformatf("DEADLINE raised at cycle %0d, before the start of frame", irq_rise_cycle));
    end
    if (hold_drained_cycle < 0) fail("the aborted solve did not drain");
    if (irq_rise_cycle < 0) begin
      fail("irq did not rise after the start of frame");
    end else if (irq_rise_cycle < hold_drained_cycle) begin
      fail($sformatf("irq rose at cycle %0d, before the solver drained at cycle %0d", irq_rise_cycle,
                     hold_drained_cycle));
    end

    // Check the slot start and the report
    reg_read(AMV_REG_DESC_STATUS, desc_status);
    reg_read(AMV_REG_IRQ_STATUS, irq_status);
    $display("deadline_sof: %0d slots started after the drain, IRQ_STATUS 0x%h, irq %b", slots_started(desc_status),
             irq_status, irq);
    if (slots_started(desc_status) != slots_base + SOF_BUSY_FRAME + 2) begin
      fail($sformatf("%0d slots started after the drain, expected %0d", slots_started(desc_status),
                     slots_base + SOF_BUSY_FRAME + 2));
    end
    if ((irq_status & DEADLINE_BIT) == 0 || irq !== 1'b1) fail("DEADLINE or irq not set after the drain");
  endtask

  // The solve of frame 1 meets a busy memory and still runs at the start of frame 3. The budget
  // is armed at twice the frame period, so only the start of frame can end that solve.
  task automatic test_deadline_sof();
    logic [31:0] desc_status;
    longint budget;
    video_setup();
    budget = 2 * frame_cycles();
    vin_late_solve_sof = SOF_BUSY_FRAME + 1;
    reg_write(AMV_REG_WDOG_BUDGET, 32'(budget));
    reg_write(AMV_REG_IRQ_ENABLE, DEADLINE_BIT);
    reg_read(AMV_REG_DESC_STATUS, desc_status);
    $display("deadline_sof: WDOG_BUDGET %0d cycles, frame period %0d cycles", budget, frame_cycles());
    fork
      run_frames(1'b0, 1'b0);
      watch_deadline_sof(sof_seen, slots_started(desc_status));
    join
    check_warps();
    if (!vin_start.exists(SOF_BUSY_FRAME + 1)) begin
      fail($sformatf("no vin_tready account of input frame %0d", SOF_BUSY_FRAME + 1));
    end else if (vin_start[SOF_BUSY_FRAME+1] > VIN_LOW_SOF_MAX) begin
      fail($sformatf("vin_tready low %0d cycles at the start of frame %0d, at most %0d",
                     vin_start[SOF_BUSY_FRAME+1], SOF_BUSY_FRAME + 1, VIN_LOW_SOF_MAX));
    end
    check_event("deadline_sof", AMV_REG_CNT_DEADLINE, 1, DEADLINE_BIT);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'h0);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'(plans.size()));
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
  endtask

  // A cut from one test source to another: the warp of the cut frame has no temporal term
  task automatic test_scene_cut();
    video_setup();
    run_frames(1'b0, 1'b0);
    check_warps();
    check_event("scene_cut", AMV_REG_CNT_SCENE_CUT, int'(meta("scene_cuts")), SCENE_CUT_BIT);
    check_counters(plans.size(), 0);
  endtask

  // Shadow writes and commits during frames, each frame against the set it took
  task automatic test_shadow();
    video_setup();
    run_frames(1'b0, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  // An early start of frame, then two frames at another view size committed during the cut one
  task automatic test_trunc_resize();
    video_setup();
    run_frames(1'b0, 1'b0);
    check_warps();
    check_counters(plans.size(), truncated_frames());
    check_event("trunc_resize", AMV_REG_CNT_TRUNCATED, truncated_frames(), TRUNCATED_BIT);
  endtask

  // AXI transactions open on the port: addresses taken, last responses not yet taken
  int axi_open = 0;
  always @(posedge clk) begin
    if (por_n !== 1'b1) begin
      axi_open <= 0;
    end else begin
      axi_open <= axi_open + int'(axi_arvalid === 1'b1 && axi_arready === 1'b1)
          + int'(axi_awvalid === 1'b1 && axi_awready === 1'b1)
          - int'(axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1)
          - int'(axi_bvalid === 1'b1 && axi_bready === 1'b1);
    end
  end

  // Every reset input at once, as at power-up, released right behind edge 1 after the release
  task automatic power_on_reset_now(input int cycles);
    #(EDGE_OFFSET);
    por_n = 1'b0;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b1;
    rst_n = 1'b1;
    panel_rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Power-on reset in mid-frame with video flowing and AXI transactions open, a read and an
  // input pixel in the first cycle after it, then a frame without a warp against the model
  task automatic test_por();
    int reset_line;
    int height;
    sums_t previous;
    sums_t current;
    bit closed;
    logic [31:0] data;
    logic slverr;
    int waited = 0;
    video_setup();
    reset_line = int'(meta("delay")) + 20;
    height = int'(meta("view_h"));
    set_timeout(7 * frame_cycles());

    $display("por: frame 0 complete, against the model");
    read_sums(previous);
    fork
      begin
        send_input(plans[0].input_frame, 0, height, -1, -1);
        blank_lines(plans[0].input_frame);
      end
      begin
        wait_output(0, 3 * frame_cycles(), closed);
        if (closed) begin
          repeat (200) @(posedge clk);
          check_frame(0, plans[0], 1'b0);
          check_sums(0, plans[0], previous, current, 1'b0);
        end
      end
    join

    $display("por: frame 1 up to line %0d, then a power-on reset while AXI transfers are open",
             reset_line);
    send_input(plans[1].input_frame, 0, reset_line, -1, -1);

    // Send the rest of the frame without gaps, so that a pixel is offered whenever the AXI port
    // is busy. At the line rate the port was found idle while pixels were offered.
    pacing = PACE_FULL;
    fork
      send_input(plans[1].input_frame, reset_line, height, -1, -1);
      begin
        // Wait for a cycle with an AXI transaction open and an input pixel offered, so that a
        // pixel is waiting in the first cycle after the reset
        @(posedge clk);
        while (!((axi_open > 0 || axi_arvalid === 1'b1 || axi_awvalid === 1'b1)
                 && vin_tvalid === 1'b1) && waited < 600_000) begin
          @(posedge clk);
          waited++;
        end
        $display("por: reset at cycle %0d with %0d AXI transactions open, arvalid %b awvalid %b, vin_tvalid %b",
                 cycle, axi_open, axi_arvalid, axi_awvalid, vin_tvalid);
        if (waited >= 600_000) fail("no AXI transaction open with an input pixel in 600,000 cycles of frame 1");
        power_on_reset_now(12);
        apb.read(AMV_REG_ID, data, slverr);
        if (slverr !== 1'b0 || data !== AMV_ID_VALUE) begin
          fail($sformatf("read in the first cycle after the reset returned 0x%h with pslverr %b",
                         data, slverr));
        end
      end
    join
    $display("por: input valid %b and taken %b in the first cycle after the reset, first pixel taken at edge %0d after the release",
             vin_first_valid, vin_first_taken, vin_first_offset + 1);
    if (vin_first_valid !== 1'b1 || vin_first_taken !== 1'b0 || vin_first_offset != 3) begin
      fail("the input pixel offered in the first cycle after the reset was not taken in the second");
    end
    check_reset_values("after the power-on reset");
    pacing = PACE_LINES;
    blank_lines(plans[1].input_frame);

    $display("por: configured again, frame 2 renders with no warp");
    video_configure();
    send_checked_frame(plans[2], height);
    check_frame(1, plans[1], 1'b1);
    check_counters(1, 0);
  endtask

  //----------------------------------------------------------------------------
  // Illegal AXI requests

  `include "dv/tb/amv_illegal_axi.svh"

  localparam logic [31:0] SOLVE_FAIL_BIT = 32'h1 << AMV_IRQ_SOLVE_FAIL_BIT;
  localparam logic [31:0] AXI_ERROR_BIT = 32'h1 << AMV_IRQ_AXI_ERROR_BIT;
  localparam int ILLEGAL_WRITE_SKIP = 2;

  task automatic check_irq(input logic expected, input string what);
    repeat (2) @(posedge clk);
    if (irq !== expected) fail($sformatf("%s: irq is %b, expected %b", what, irq, expected));
  endtask

  // Answer, interrupt and report of one forced request, then the interrupt cleared
  task automatic illegal_event(input bit write);
    wait_illegal_answer(write, 2 * frame_cycles());
    check_irq(1'b1, $sformatf("AXI_ILLEGAL enabled, after the %s", write ? "write" : "read"));
    check_illegal_report(write);
    apb.read_expect(AMV_REG_IRQ_STATUS, AXI_ILLEGAL, AXI_ILLEGAL | AXI_ERROR_BIT | TRUNCATED_BIT, 1'b0);
    reg_write(AMV_REG_IRQ_STATUS, AXI_ILLEGAL);
    check_irq(1'b0, "AXI_ILLEGAL cleared");
  endtask

  // Slot n solves frame n - 1, so each request is armed at the start of frame that opens its slot
  task automatic illegal_requests();
    while (vin_sof_cycle.size() < 3) @(posedge clk);
    $display("illegal_axi: solve of frame 1, first bin read forced across a 4 KB page");
    arm_injection(1'b0, AMV_RID_FEED_BINS, 0, CHECK_PAGE);
    illegal_event(1'b0);
    while (vin_sof_cycle.size() < 4) @(posedge clk);
    $display("illegal_axi: solve of frame 2, record write %0d of engine 1 forced to an unaligned address across a 4 KB page",
             ILLEGAL_WRITE_SKIP);
    arm_injection(1'b1, AMV_WID_SOLVER1, ILLEGAL_WRITE_SKIP, CHECK_ALIGN | CHECK_PAGE);
    illegal_event(1'b1);
  endtask

  // Frames 0 to 4, the solves of frames 1 and 2 failed by an illegal read and an illegal write.
  // Every output frame, the kept warp of frame 0 and the warp of frame 3 are checked against the model.
  task automatic test_illegal_axi();
    video_setup();
    reg_write(AMV_REG_IRQ_ENABLE, AXI_ILLEGAL);
    fork
      run_frames(1'b0, 1'b0);
      illegal_requests();
    join
    check_warps();
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'd2);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'h0);
    reg_expect(AMV_REG_CNT_DEADLINE, 32'h0);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'(plans.size()));
    apb.read_expect(AMV_REG_IRQ_STATUS, SOLVE_FAIL_BIT, SOLVE_FAIL_BIT | AXI_ILLEGAL | AXI_ERROR_BIT | TRUNCATED_BIT, 1'b0);
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
    for (int c = 0; c < AMV_RD_CLIENTS; c++) begin
      $display("illegal_axi: client %0d took %0d reads and %0d writes", c, requests_by_client[0][c],
               requests_by_client[1][c]);
    end
  endtask

  //----------------------------------------------------------------------------
  // Corner cases: short band, no correspondences and twice the baseline

  localparam logic [31:0] HALF_PIXEL = 32'd2048;

  // Every vertex of the warps of warps.txt within half a pixel of the regular grid
  task automatic check_near_grid();
    int fd;
    string line;
    string name;
    int slot;
    int cols = int'(meta("grid_cols"));
    int rows = int'(meta("grid_rows"));
    logic [39:0] scratch = 40'(meta("scratch"));
    fd = open_file("warps.txt");
    if (fd == 0) return;
    while (next_line(fd, line)) begin
      int far = 0;
      if ($sscanf(line, "%s %d", name, slot) != 2) continue;
      for (int problem = 0; problem < AMV_PROBLEMS; problem++) begin
        for (int column = 0; column < cols; column++) begin
          for (int row = 0; row < rows; row++) begin
            logic [39:0] address = scratch + AMV_SCR_WARP + AMV_SCR_WARP_SLOT * 40'(slot)
                + AMV_SCR_WARP_PROBLEM * 40'(problem) + 40'(4 * (WARP_ROWS * column + row));
            logic signed [31:0] got = dram.read32(address);
            if (got > $signed(HALF_PIXEL) || got < -$signed(HALF_PIXEL)) far++;
          end
        end
      end
      $display("video: warp %s in slot %0d: %0d vertices more than 0.5 pixel off the regular grid",
               name, slot, far);
      if (far != 0) fail($sformatf("warp %s: %0d vertices off the regular grid", name, far));
    end
    $fclose(fd);
  endtask

  // Fill every warp slot with a pattern, so that a warp word the solve never wrote shows
  task automatic preload_warp_slots();
    logic [39:0] scratch = 40'(meta("scratch"));
    int cols = int'(meta("grid_cols"));
    for (int slot = 0; slot < AMV_WARP_SLOTS; slot++) begin
      for (int problem = 0; problem < AMV_PROBLEMS; problem++) begin
        for (int column = 0; column < cols; column++) begin
          for (int row = 0; row < WARP_ROWS; row++) begin
            logic [39:0] address = scratch + AMV_SCR_WARP + AMV_SCR_WARP_SLOT * 40'(slot)
                + AMV_SCR_WARP_PROBLEM * 40'(problem) + 40'(4 * (WARP_ROWS * column + row));
            dram.write32(address, {16'hA5C3, 2'(slot), 2'(problem), 12'(WARP_ROWS * column + row)});
          end
        end
      end
    end
    $display("video: warp slots filled with a pattern");
  endtask

  // Three frames on a 32x4 grid, whose band of five is shorter than the scalar product
  task automatic test_short_band();
    video_setup();
    preload_warp_slots();
    reg_expect(AMV_REG_GRID_SIZE, 32'(meta("grid_rows")) << 16 | 32'(meta("grid_cols")));
    $display("short_band: %0dx%0d grid, band %0d", meta("grid_cols"), meta("grid_rows"),
             meta("grid_rows") + 1);
    run_frames(1'b0, 1'b0);
    check_warps();
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  // A clip frame, a flat frame without features after a cut, then another clip frame; the
  // match count of each frame is read at the start of the next one
  task automatic test_nomatch();
    video_setup();
    preload_warp_slots();
    run_frames(1'b0, 1'b0);
    check_warps();
    check_near_grid();
    reg_expect(AMV_REG_CNT_MATCHES, 32'(meta("matches_last")));
    check_event("nomatch", AMV_REG_CNT_SCENE_CUT, int'(meta("scene_cuts")), SCENE_CUT_BIT);
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  // Views from -0.5 to 1.5 at twice the baseline, the last frame rendered with a solved warp
  task automatic test_baseline2();
    video_setup();
    preload_warp_slots();
    run_frames(1'b0, 1'b0);
    check_warps();
    apb.read_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 1'b0);
    check_counters(plans.size(), 0);
  endtask

  //----------------------------------------------------------------------------
  // Target run at 1080p geometry, outside the regular suite

  task automatic poll_status(input logic [31:0] mask, input longint max_cycles, input string what);
    logic [31:0] status;
    longint start = cycle;
    forever begin
      reg_read(AMV_REG_STATUS, status);
      if ((status & mask) == mask) return;
      if (cycle - start > max_cycles) begin
        fail($sformatf("%s not reached after %0d cycles", what, max_cycles));
        return;
      end
      repeat (2000) @(posedge clk);
    end
  endtask

  // Send the band lines of a target frame at the 1080p60 line period, then read the counters
  task automatic target_frame(input int index, input int delay, input int output_frame);
    sums_t previous;
    sums_t current;
    int lines = int'(meta("target_lines"));
    read_sums(previous);
    $display("target: frame %0d, %0d lines at a delay of %0d lines", index, lines, delay);
    send_input(index, 0, lines, -1, -1);
    read_sums(current);
    $display("target: delay %0d lines: output frame %0d, late %0d, early %0d, CNT_OUT_WAIT %0d over the first %0d input lines",
             delay, output_frame, current.count_late - previous.count_late,
             current.count_early - previous.count_early, current.out_wait - previous.out_wait, lines);
    meta_values["delay"] = delay;
    check_delay(output_frame, index);
    if (current.count_late != previous.count_late) fail($sformatf("delay %0d: late splats", delay));
    if (current.count_early != previous.count_early) fail($sformatf("delay %0d: early splats", delay));
    if (current.out_wait != previous.out_wait) fail($sformatf("delay %0d: the output waited on the render", delay));
  endtask

  // Check the weight sums of the last completed output frame, one that ended early
  task automatic target_weights(input int output_frame);
    sums_t sums;
    read_sums(sums);
    $display("target: output frame %0d weight: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d",
             output_frame, sums.emitted, sums.retired, sums.late, sums.early, sums.discarded);
    if (sums.emitted == 0 || sums.retired == 0) fail($sformatf("output frame %0d: no weight emitted or retired", output_frame));
    if (sums.emitted != sums.retired + sums.late + sums.early + sums.discarded) begin
      fail($sformatf("output frame %0d: weight sums do not add up", output_frame));
    end
    if (sums.late != 0 || sums.early != 0) fail($sformatf("output frame %0d: late or early weight", output_frame));
  endtask

  // Wait until the weight sums hold a frame other than the one whose emitted weight is given
  task automatic target_sums_change(input longint emitted, input int output_frame);
    longint value;
    longint start = cycle;
    forever begin
      read_sum(AMV_REG_SUM_EMITTED_LO, value);
      if (value != emitted) return;
      if (cycle - start > 400_000) begin
        fail($sformatf("weight sums of output frame %0d not latched %0d cycles after its early end",
                       output_frame, cycle - start));
        return;
      end
      repeat (2000) @(posedge clk);
    end
  endtask

  // Shadow registers of the measured frames
  task automatic target_band_registers();
    int fd;
    string line;
    logic [15:0] offset;
    logic [31:0] value;
    fd = open_file("registers_band.txt");
    if (fd == 0) return;
    while (next_line(fd, line)) begin
      if ($sscanf(line, "%h %h", offset, value) == 2) reg_write(offset, value);
    end
    $fclose(fd);
  endtask

  // Frame 0 is analysed and solved at 1080p. Frame 1 is dropped for a delay out of range, so that
  // its slot solves frame 0 without analysing or rendering a frame. Frames 2 and 3 are measured
  // with the warp of frame 0 over their first band lines, at the anti-aliasing limit of the
  // lattice. The start of frame of each next frame ends the one before it early, and a core reset
  // ends frame 4. Every line keeps the 1080p60 line period.
  task automatic test_target();
    int height = int'(meta("view_h"));
    int margin;
    int delay_first = int'(meta("delay"));
    int delay_second = int'(meta("delay_second"));
    logic [31:0] info;
    sums_t first_sums;
    // Measure the largest delay first when asked, so that it follows no early-ended frame
    if ($test$plusargs("target_largest_first")) begin
      delay_first  = int'(meta("delay_second"));
      delay_second = int'(meta("delay"));
    end
    keep_pixels = 1'b0;
    sink.strict = 1'b0;
    margin = int'(meta("margin"));
    set_timeout(60_000_000);
    video_configure();
    pacing = PACE_LINES;
    check_line_rate = 1'b1;

    // Render one view in frame 0, then blank lines as a live source sends them
    reg_write(AMV_REG_VIEW_CFG, 32'(meta("view_cfg_first")));
    reg_write(AMV_REG_COMMIT, PENDING);
    $display("target: frame 0, %0d lines at %0d cycles a line, margin %0d rows", height,
             meta("line_period"), margin);
    send_input(0, 0, height, -1, -1);
    blank_lines(0);

    // Drop frame 1 at the port while its slot solves frame 0
    reg_write(AMV_REG_OUT_DELAY, 32'(meta("delay_dropped")) | 32'(margin) << 16);
    reg_write(AMV_REG_COMMIT, PENDING);
    $display("target: frame 1, %0d lines, dropped for its delay", int'(meta("dropped_lines")));
    send_input(1, 0, int'(meta("dropped_lines")), -1, -1);
    reg_read(AMV_REG_ERROR_INFO, info);
    if (info[15:8] != 8'(AMV_CFG_DELAY)) fail($sformatf("frame 1 gave ERROR_INFO code %0d, expected %0d", info[15:8], AMV_CFG_DELAY));
    target_band_registers();
    reg_write(AMV_REG_OUT_DELAY, 32'(delay_first) | 32'(margin) << 16);
    reg_write(AMV_REG_COMMIT, PENDING);
    poll_status(WARP_VALID, 20_000_000, "a complete warp of frame 0");
    $display("target: warp of frame 0 complete at cycle %0d", cycle);
    repeat (20_000) @(posedge clk);

    // Send frames 2 and 3 into a sink paced at the panel rate
    sink.pace_period = int'(meta("panel_period"));
    sink.pace_pixels = int'(meta("panel_w"));
    $display("target: frames 2 and 3, %0d of the %0d splats of unit 0 in their first %0d lines take more than one EWA pass (%0d of %0d over the four units)",
             meta("band_multi"), meta("band_splats"), meta("target_lines"), meta("band_multi_all"),
             meta("band_splats_all"));
    target_frame(2, delay_first, 1);
    reg_write(AMV_REG_OUT_DELAY, 32'(delay_second) | 32'(margin) << 16);
    reg_write(AMV_REG_COMMIT, PENDING);
    target_frame(3, delay_second, 2);
    target_weights(1);
    read_sums(first_sums);

    // End frame 3 with the start of frame 4, then frame 4 with a core reset
    send_input(4, 0, int'(meta("end_lines")), -1, -1);
    target_sums_change(first_sums.emitted, 2);
    target_weights(2);
    reg_expect(AMV_REG_CNT_DEADLINE, 32'h0);
    core_reset(12);
    $display("target: core reset at cycle %0d ends frame 4", cycle);
  endtask

  `include "tb_inline_recovery.svh"
  `include "tb_inline_repairs.svh"

  //----------------------------------------------------------------------------
  // Run

  initial begin
    longint value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/tb";
    if ($value$plusargs("timeout=%d", value)) begin
      timeout_cycles = value;
      timeout_given  = 1'b1;
    end
    $display("tb_inline: test %s, build folder %s, watchdog %0d cycles", test_name, build_dir,
             timeout_cycles);
    build_register_map();
    source.valid_percent = 100;
    sink.ready_percent   = 100;

    // Start the reset synchronizers high and then assert every reset, so that each synchronized
    // reset falls with an edge. A simulator that starts its flops at zero would otherwise never
    // reset the flops behind them before the first clock edge.
    force dut.u_core.u_axi_guard.u_core_rst_sync.sync = 1'b1;
    force dut.u_core.u_axi_guard.u_por_sync.u_sync.sync = 1'b1;
    force dut.u_panel_reset.sync = 1'b1;
    force dut.u_panel_out.u_panel_reset_core.u_sync.sync = 1'b1;
    force dut.u_panel_out.u_core_reset_panel.u_sync.sync = 1'b1;
    #0.05;
    release dut.u_core.u_axi_guard.u_core_rst_sync.sync;
    release dut.u_core.u_axi_guard.u_por_sync.u_sync.sync;
    release dut.u_panel_reset.sync;
    release dut.u_panel_out.u_panel_reset_core.u_sync.sync;
    release dut.u_panel_out.u_core_reset_panel.u_sync.sync;
    #0.05;
    por_n = 1'b0;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    power_on_reset(8);

    case (test_name)
      "reg_reset": test_reg_reset();
      "panel_reset": test_panel_reset();
      "core_reset": test_core_reset();
      "frames": test_frames();
      "sink_random": begin
        panel_half = 1.25;
        test_sink_random();
      end
      "delay_min", "delay_max": test_delay();
      "input_gaps": test_input_gaps();
      "full_rate": test_full_rate();
      "early_sof": test_early_sof();
      "core_reset_video": test_core_reset_video();
      "panel_reset_video": test_panel_reset_video();
      "config_error": test_config_error();
      "limits": test_limits();
      "inline_errors": test_inline_errors();
      "deadline": test_deadline();
      "deadline_sof": test_deadline_sof();
      "scene_cut": test_scene_cut();
      "shadow": test_shadow();
      "trunc_resize": test_trunc_resize();
      "por": test_por();
      "early_end": test_early_end();
      "illegal_axi": test_illegal_axi();
      "short_band": test_short_band();
      "nomatch": test_nomatch();
      "baseline2": test_baseline2();
      "recovery_midline": test_recovery_midline();
      "recovery_midframe": test_recovery_midframe();
      "recovery_double": test_recovery_double();
      "recovery_cut": test_recovery_cut();
      "recovery_late_solve": test_recovery_late_solve();
      "cut_resize": test_cut_resize();
      "early_end_all_rows", "early_end_all_rows_twice", "early_end_few_rows": test_early_end_rows();
      "late_below_panel": test_late_below_panel();
      "delay_margin_limit": test_refused_then_frame(1'b1);
      "panel_step_limit": test_refused_then_frame(1'b0);
      "stream_full": begin
        load_meta();
        test_stream_full();
      end
      "target": begin
        load_meta();
        test_target();
      end
      default: $fatal(1, "tb: unknown test %s", test_name);
    endcase

    // Summary. A test without a frame must leave the panel silent.
    if (meta_values.size() != 0 && errors == 0) poll_status(32'h1, 2 * frame_cycles(), "STATUS.IDLE at the end");
    repeat (20) @(posedge clk);
    dram.check_idle();
    errors += apb.error_count + dram.error_count + sink.error_count;
    if (meta_values.size() == 0 && sink.pixels_received != 0)
      fail($sformatf("%0d panel pixels without an input frame", sink.pixels_received));
    $display("tb_inline: %s ran %0d APB accesses and %0d input pixels in %0d cycles, %0d errors",
             test_name, apb.access_count, vin_taken, cycle, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %s", test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
