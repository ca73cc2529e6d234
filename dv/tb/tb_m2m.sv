// Memory-to-memory top-level testbench

`timescale 1ns / 1ps

module tb_m2m;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_fp.vh"

  localparam realtime CLOCK_HALF = 0.8335;
  localparam realtime EDGE_OFFSET = 0.4;
  localparam logic [31:0] ALL = 32'hFFFF_FFFF;

  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_RW_IDLE,
    ACCESS_W1C,
    ACCESS_SHADOW
  } access_t;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    int code;
    string what;
  } config_case_t;

  // Single-bit field masks
  localparam logic [31:0] STOPPED = 32'h1 << AMV_IRQ_STOPPED_BIT;
  localparam logic [31:0] CONFIG_ERROR = 32'h1 << AMV_IRQ_CONFIG_ERROR_BIT;
  localparam logic [31:0] PENDING = 32'h1 << AMV_COMMIT_PENDING_BIT;
  localparam logic [31:0] FULL = 32'h1 << AMV_STATUS_DESC_FULL_BIT;

  // Largest horizontal panel step that the configuration check accepts, u4.12
  localparam logic [15:0] PANEL_STEP_X_MAX = 16'h6B1F;

  typedef struct {
    logic [15:0] addr;
    string name;
    logic [31:0] reset;
    logic [31:0] reset_mask;
    logic [31:0] mask;
    access_t access;
  } register_t;

  // Clock, resets and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic por_n = 1'b1;

  // Core reset as the block applies it
  `include "dv/amv_reset_taken.svh"
  logic core_rst_n;
  `AMV_RESET_TAKEN(clk, rst_n, core_rst_n, core_rst_stages)

  // Both resets asserted before the first clock edge, assertions held off up to that edge
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, clk, #(EDGE_OFFSET); por_n = 1'b0; rst_n = 1'b0;)

  `include "dv/tb/amv_top_nets.svh"

  // Run state
  string test_name;
  string build_dir;
  longint cycle = 0;
  longint timeout_cycles = 2_000_000;
  int errors = 0;
  register_t registers[$];
  logic [31:0] config_values[logic [15:0]];

  // Reset bookkeeping for the monitors
  longint release_cycle = -100;
  bit guard_window = 1'b0;
  longint apb_done_cycle = -1;

  always #(CLOCK_HALF) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  amv_m2m_top dut (
      `include "dv/tb/amv_top_connections.svh"
  );

  `include "dv/tb/amv_top_models.svh"

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $fatal(1, "tb: watchdog expired after %0d cycles in test %s", cycle, test_name);
    end
  end

`ifdef AMV_NETLIST
  // Report progress every +progress=N cycles, since a netlist runs far slower
  longint progress_cycles = 10000;

  initial void'($value$plusargs("progress=%d", progress_cycles));

  always @(posedge clk) begin
    if (cycle % progress_cycles == 0) $display("tb_m2m: cycle %0d", cycle);
  end
`endif

  function automatic void fail(input string text);
    $error("tb: %s", text);
    errors++;
  endfunction

  // APB completions and pready during a core reset. Edge k after the reset input
  // rises sees cycle == release_cycle + k - 1; edge 3 is the first that may see pready.
  // The reset takes effect two edges after the input falls.
  always @(posedge rst_n) release_cycle = cycle;

  always @(posedge clk) begin
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) apb_done_cycle = cycle;
    if (por_n === 1'b1 && apb_pready !== 1'b0 && (core_rst_n === 1'b0 || cycle - release_cycle <= 1)) begin
      fail($sformatf("apb_pready is %b inside the core reset", apb_pready));
    end
  end

  // No new AXI request may be presented after a core reset until nothing is outstanding.
  // Checked at the falling edge, where the request driven at the last rising edge and
  // the DRAM's count after that edge are both settled.
  logic aw_pending_prev = 1'b0;
  logic ar_pending_prev = 1'b0;

  always @(posedge clk) begin
    if (core_rst_n === 1'b0 && por_n === 1'b1) guard_window = 1'b1;
  end

  always @(negedge clk) begin
    bit aw_new;
    bit ar_new;
    aw_new = axi_awvalid === 1'b1 && !aw_pending_prev;
    ar_new = axi_arvalid === 1'b1 && !ar_pending_prev;
    if (guard_window && dram.outstanding() > 0 && (aw_new || ar_new)) begin
      fail($sformatf("a new AXI %s request was presented with %0d transactions outstanding after a core reset",
                     aw_new ? "write" : "read", dram.outstanding()));
    end
    if (guard_window && dram.outstanding() == 0) guard_window = 1'b0;
    aw_pending_prev = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
    ar_pending_prev = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
  end

  // Register map, values from the interface specification
  function automatic void add_register(input logic [15:0] addr, input string name,
                                       input access_t access, input logic [31:0] reset,
                                       input logic [31:0] mask);
    register_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.reset_mask = ALL;
    entry.mask = mask;
    registers.push_back(entry);
  endfunction

  function automatic void build_register_map();
    registers.delete();
    add_register(AMV_REG_ID, "ID", ACCESS_RO, AMV_ID_VALUE, ALL);
    add_register(AMV_REG_BUILD, "BUILD", ACCESS_RO, 32'h0, ALL);
    registers[$].reset_mask = 32'h1 << AMV_BUILD_INLINE_BIT;
    add_register(AMV_REG_CTRL, "CTRL", ACCESS_RW, 32'h0, 32'h0000_0003);
    add_register(AMV_REG_COMMIT, "COMMIT", ACCESS_RW, 32'h0, 32'h0000_0001);
    add_register(AMV_REG_STATUS, "STATUS", ACCESS_RO, 32'h1, ALL);
    add_register(AMV_REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'h0000_03FF);
    add_register(AMV_REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 32'h0, 32'h0000_03FF);
    add_register(AMV_REG_ERROR_INFO, "ERROR_INFO", ACCESS_RO, 32'h0, ALL);
    add_register(AMV_REG_SCRATCH_LO, "SCRATCH_LO", ACCESS_RW_IDLE, 32'h0, 32'hFFFF_F000);
    add_register(AMV_REG_SCRATCH_HI, "SCRATCH_HI", ACCESS_RW_IDLE, 32'h0, 32'h0000_00FF);
    add_register(AMV_REG_WDOG_BUDGET, "WDOG_BUDGET", ACCESS_RW, 32'h0, ALL);
    add_register(AMV_REG_DESC_IN_LO, "DESC_IN_LO", ACCESS_RW, 32'h0, ALL);
    add_register(AMV_REG_DESC_IN_HI, "DESC_IN_HI", ACCESS_RW, 32'h0, 32'h0000_00FF);
    add_register(AMV_REG_DESC_IN_STRIDE, "DESC_IN_STRIDE", ACCESS_RW, 32'h0, ALL);
    add_register(AMV_REG_DESC_OUT_LO, "DESC_OUT_LO", ACCESS_RW, 32'h0, ALL);
    add_register(AMV_REG_DESC_OUT_HI, "DESC_OUT_HI", ACCESS_RW, 32'h0, 32'h0000_00FF);
    add_register(AMV_REG_DESC_OUT_STRIDE, "DESC_OUT_STRIDE", ACCESS_RW, 32'h0, ALL);
    add_register(AMV_REG_DESC_STATUS, "DESC_STATUS", ACCESS_RO, 32'h0, ALL);

    // Shadow set
    add_register(AMV_REG_IN_SIZE, "IN_SIZE", ACCESS_SHADOW, 32'h0, 32'h07FF_07FF);
    add_register(AMV_REG_IN_FORMAT, "IN_FORMAT", ACCESS_SHADOW, 32'h0, 32'h0000_0007);
    add_register(AMV_REG_ANA_STEP, "ANA_STEP", ACCESS_SHADOW, 32'h0, ALL);
    add_register(AMV_REG_GRID_SIZE, "GRID_SIZE", ACCESS_SHADOW, 32'h0, 32'h007F_00FF);
    add_register(AMV_REG_GRID_STEP, "GRID_STEP", ACCESS_SHADOW, 32'h0, ALL);
    add_register(AMV_REG_GRID_RECIP, "GRID_RECIP", ACCESS_SHADOW, 32'h0, ALL);
    add_register(AMV_REG_FEAT_CFG, "FEAT_CFG", ACCESS_SHADOW, 32'h0, 32'h000F_FFFF);
    add_register(AMV_REG_MATCH_CFG, "MATCH_CFG", ACCESS_SHADOW, 32'h0, 32'h0F1F_01FF);
    add_register(AMV_REG_MATCH_RANGE, "MATCH_RANGE", ACCESS_SHADOW, 32'h0, 32'h03FF_03FF);
    add_register(AMV_REG_LAMBDA_T, "LAMBDA_T", ACCESS_SHADOW, AMV_FP_ZERO, ALL);
    add_register(AMV_REG_LAMBDA_PT, "LAMBDA_PT", ACCESS_SHADOW, AMV_FP_ZERO, ALL);
    add_register(AMV_REG_LAMBDA_SAL, "LAMBDA_SAL", ACCESS_SHADOW, AMV_FP_ZERO, ALL);
    add_register(AMV_REG_LAMBDA_EDGE, "LAMBDA_EDGE", ACCESS_SHADOW, AMV_FP_ZERO, ALL);
    add_register(AMV_REG_ANCHOR, "ANCHOR", ACCESS_SHADOW, AMV_FP_ZERO, ALL);
    add_register(AMV_REG_SCENE_CUT, "SCENE_CUT", ACCESS_SHADOW, 32'h0, 32'h0000_FFFF);
    add_register(AMV_REG_VIEW_CFG, "VIEW_CFG", ACCESS_SHADOW, 32'h0, 32'hFFFF_000F);
    for (int v = 0; v < AMV_VIEWS_MAX; v++) begin
      add_register(AMV_REG_VIEW_K0 + 16'(4 * v), $sformatf("VIEW_K%0d", v), ACCESS_SHADOW, 32'h0,
                   32'h0001_FFFF);
    end
    add_register(AMV_REG_PANEL_SIZE, "PANEL_SIZE", ACCESS_SHADOW, 32'h0, 32'h0FFF_0FFF);
    add_register(AMV_REG_PANEL_STEP, "PANEL_STEP", ACCESS_SHADOW, 32'h0, ALL);
    add_register(AMV_REG_LATTICE, "LATTICE", ACCESS_SHADOW, 32'h0, 32'h0000_FFFF);
    add_register(AMV_REG_SIGMA2_DISP, "SIGMA2_DISP", ACCESS_SHADOW, 32'h0, 32'h0000_FFFF);
    add_register(AMV_REG_OUT_DELAY, "OUT_DELAY", ACCESS_SHADOW, 32'h0, 32'h003F_003F);
    add_register(AMV_REG_ZERO_CODE, "ZERO_CODE", ACCESS_SHADOW, 32'h0, 32'h0000_03FF);

    // Counters and weight sums
    for (logic [15:0] addr = AMV_REG_CNT_FRAMES_IN; addr <= AMV_REG_CNT_OUT_WAIT; addr += 4) begin
      add_register(addr, $sformatf("counter 0x%h", addr), ACCESS_RO, 32'h0, ALL);
    end
    for (logic [15:0] addr = AMV_REG_SUM_EMITTED_LO; addr <= AMV_REG_CNT_EARLY; addr += 4) begin
      add_register(addr, $sformatf("counter 0x%h", addr), ACCESS_RO, 32'h0, ALL);
    end
  endfunction

  function automatic int find_register(input logic [15:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return i;
    return -1;
  endfunction

  // Addresses that no register, counter or program word occupies
  function automatic void unmapped_addresses(output logic [15:0] list[$]);
    list = '{16'h002C, 16'h0030, 16'h003C, 16'h0060, 16'h0080, 16'h00FC, 16'h017C, 16'h01A0,
             16'h01FC, 16'h022C, 16'h023C, 16'h0270, 16'h02FC, 16'h0400, 16'h0800, 16'h0FFC,
             16'h1800, 16'h1FFC, 16'h2000, 16'h4000, 16'h8000, 16'hFFFC};
  endfunction

  // Register access helpers
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    apb.write_expect(addr, data, 4'hF, 1'b0);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb.read(addr, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read of 0x%h gave pslverr", addr));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] data,
                            input logic [31:0] mask);
    apb.read_expect(addr, data, mask, 1'b0);
  endtask

  // Read until (data & mask) == value; fails after max_reads
  task automatic reg_poll(input logic [15:0] addr, input logic [31:0] value,
                          input logic [31:0] mask, input int max_reads, input string what);
    bit matched;
    apb.poll(addr, value, mask, max_reads, matched);
    if (!matched) fail($sformatf("%s: 0x%h never read 0x%h under mask 0x%h", what, addr, value, mask));
  endtask

  // Edge, counted from the release of the core reset, at which the last APB access
  // ended. Waits past the edge so that the monitor has recorded it.
  task automatic apb_done_edge(input longint reset_release, output longint edge_number);
    #(EDGE_OFFSET / 2);
    edge_number = apb_done_cycle - reset_release + 1;
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_irq(input logic expected, input string what);
    idle_cycles(2);
    if (irq !== expected) fail($sformatf("%s: irq is %b, expected %b", what, irq, expected));
  endtask

  // Resets. Inputs change between clock edges, as they would from an asynchronous source.
  task automatic power_on_reset(input int cycles);
    @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Assert the core reset alone, release it after cycles edges and return right behind
  // edge 1 after the release, so that an APB call made at once presents its setup
  // phase in the first cycle after the reset.
  task automatic core_reset(input int cycles);
    #(EDGE_OFFSET);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(EDGE_OFFSET);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // A configuration for 320x180 side-by-side views, 32x18 grid and a 640x360 panel
  function automatic void default_config();
    config_values.delete();
    config_values[AMV_REG_IN_SIZE] = {5'd0, 11'd180, 5'd0, 11'd320};
    config_values[AMV_REG_IN_FORMAT] = 32'h1 << AMV_FMT_SMALL_ANA_BIT;
    config_values[AMV_REG_ANA_STEP] = {16'h1400, 16'h1400};
    config_values[AMV_REG_GRID_SIZE] = {9'd0, 7'd18, 8'd0, 8'd32};
    config_values[AMV_REG_GRID_STEP] = {16'd2711, 16'd2643};
    config_values[AMV_REG_GRID_RECIP] = {16'd6189, 16'd6349};
    config_values[AMV_REG_FEAT_CFG] = {12'd0, 4'd4, 16'h0100};
    config_values[AMV_REG_MATCH_CFG] = {4'd0, 4'd2, 3'd0, 5'd9, 7'd0, 9'd64};
    config_values[AMV_REG_MATCH_RANGE] = {6'd0, 10'd32, 6'd0, 10'h3E0};
    config_values[AMV_REG_LAMBDA_T] = AMV_FP_ONE;
    config_values[AMV_REG_LAMBDA_PT] = AMV_FP_ONE;
    config_values[AMV_REG_LAMBDA_SAL] = AMV_FP_ONE;
    config_values[AMV_REG_LAMBDA_EDGE] = AMV_FP_ONE;
    config_values[AMV_REG_ANCHOR] = AMV_FP_ONE;
    config_values[AMV_REG_SCENE_CUT] = 32'h0000_0800;
    config_values[AMV_REG_VIEW_CFG] = {16'h1000, 12'd0, 4'd5};
    for (int v = 0; v < AMV_VIEWS_MAX; v++) begin
      logic [15:0] position = v < 5 ? 16'(v * 16'h0400) : 16'h0;
      config_values[AMV_REG_VIEW_K0+16'(4*v)] = {15'd0, v >= 3, position};
    end
    config_values[AMV_REG_PANEL_SIZE] = {4'd0, 12'd360, 4'd0, 12'd640};
    config_values[AMV_REG_PANEL_STEP] = {16'h2000, 16'h2000};
    config_values[AMV_REG_LATTICE] = {16'd0, 4'd5, 4'd0, 4'd1, 4'd2};
    config_values[AMV_REG_SIGMA2_DISP] = 32'd351;
    config_values[AMV_REG_OUT_DELAY] = {10'd0, 6'd8, 10'd0, 6'd12};
    config_values[AMV_REG_ZERO_CODE] = 32'h200;
  endfunction

  task automatic write_config();
    foreach (config_values[addr]) reg_write(addr, config_values[addr]);
  endtask

  // Scratch, shadow set and one descriptor, so that enabling starts a slot
  localparam logic [39:0] SCRATCH_BASE = 40'h00_4000_0000;
  localparam logic [39:0] INPUT_BASE = 40'h00_0100_0000;
  localparam logic [39:0] OUTPUT_BASE = 40'h00_0200_0000;
  localparam logic [31:0] INPUT_STRIDE = 32'd2560;
  localparam logic [31:0] OUTPUT_STRIDE = 32'd2560;

  task automatic write_scratch();
    reg_write(AMV_REG_SCRATCH_LO, SCRATCH_BASE[31:0]);
    reg_write(AMV_REG_SCRATCH_HI, {24'd0, SCRATCH_BASE[39:32]});
  endtask

  task automatic stage_descriptor(input int frame);
    logic [39:0] input_addr = INPUT_BASE + 40'(frame) * 40'h8_0000;
    reg_write(AMV_REG_DESC_IN_LO, input_addr[31:0]);
    reg_write(AMV_REG_DESC_IN_HI, {24'd0, input_addr[39:32]});
    reg_write(AMV_REG_DESC_IN_STRIDE, INPUT_STRIDE);
    reg_write(AMV_REG_DESC_OUT_LO, OUTPUT_BASE[31:0]);
    reg_write(AMV_REG_DESC_OUT_HI, {24'd0, OUTPUT_BASE[39:32]});
    reg_write(AMV_REG_DESC_OUT_STRIDE, OUTPUT_STRIDE);
  endtask

  task automatic prepare_slot(input int descriptors);
    write_scratch();
    prepare_slot_config(descriptors);
  endtask

  // The scratch registers are left alone, so this also works while the block is busy
  task automatic prepare_slot_config(input int descriptors);
    default_config();
    write_config();
    reg_write(AMV_REG_COMMIT, 32'h1);
    for (int i = 0; i < descriptors; i++) begin
      stage_descriptor(i);
      reg_write(AMV_REG_DESC_PUSH, 32'h0);
    end
  endtask

  // Enable and wait for the first slot start, seen as STATUS.BUSY
  task automatic start_slots(output bit started);
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_ENABLE_BIT);
    apb.poll(AMV_REG_STATUS, 32'h1 << AMV_STATUS_BUSY_BIT, 32'h1 << AMV_STATUS_BUSY_BIT, 200,
             started);
    if (!started) fail("no slot started within 200 reads of STATUS after CTRL.ENABLE");
  endtask

  // Fill the input frames with a pattern so that reads return known data
  function automatic void preload_input(input int frames);
    for (int frame = 0; frame < frames; frame++) begin
      for (int line = 0; line < 180; line++) begin
        for (int x = 0; x < 640; x += 8) begin
          logic [39:0] addr = INPUT_BASE + 40'(frame) * 40'h8_0000 + 40'(line) * INPUT_STRIDE + 40'(4 * x);
          logic [255:0] word;
          for (int p = 0; p < 8; p++) word[32*p+:32] = {2'b00, 10'(x + p), 10'(line), 10'(frame * 37)};
          dram.write_word(addr, word);
        end
      end
    end
  endfunction

  // Wait until the DRAM has nothing outstanding
  task automatic wait_axi_idle(input int max_cycles, input string what);
    int cycles = 0;
    while (dram.outstanding() != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > max_cycles) begin
        fail($sformatf("%s: %0d AXI transactions still outstanding after %0d cycles", what,
                       dram.outstanding(), cycles));
        break;
      end
    end
  endtask

  // Check every register against its reset value
  task automatic check_reset_values(input string what);
    int errors_before = apb.error_count;
    foreach (registers[i]) begin
      apb.read_expect(registers[i].addr, registers[i].reset, registers[i].reset_mask, 1'b0);
    end
    if (apb.error_count != errors_before) begin
      fail($sformatf("%s: %0d registers off their reset values", what, apb.error_count - errors_before));
    end
    if (irq !== 1'b0) fail($sformatf("%s: irq is %b", what, irq));
  endtask

  //----------------------------------------------------------------------------
  // Tests

  task automatic test_reg_reset();
    $display("reg_reset: reading %0d registers", registers.size());
    check_reset_values("after power-on reset");
  endtask

  // Walk data and strobes through one writable register, keeping a model of its value
  task automatic exercise_register(input register_t entry);
    logic [31:0] model = entry.reset;
    logic [31:0] patterns[$] = '{ALL, 32'h0, 32'hA5C3_5A3C, 32'h5A3C_A5C3};

    foreach (patterns[p]) begin
      reg_write(entry.addr, patterns[p]);
      model = patterns[p];
      reg_expect(entry.addr, model, entry.mask);
    end

    // Single strobes
    for (int lane = 0; lane < 4; lane++) begin
      logic [31:0] data = 32'h1111_1111 * (lane + 6);
      apb.write_expect(entry.addr, data, 4'(1 << lane), 1'b0);
      model[8*lane+:8] = data[8*lane+:8];
      reg_expect(entry.addr, model, entry.mask);
    end

    // Random data and strobes, none included
    repeat (6) begin
      logic [31:0] data = $urandom();
      logic [3:0] strobes = 4'($urandom_range(15, 0));
      apb.write_expect(entry.addr, data, strobes, 1'b0);
      for (int lane = 0; lane < 4; lane++) if (strobes[lane]) model[8*lane+:8] = data[8*lane+:8];
      reg_expect(entry.addr, model, entry.mask);
    end

    reg_write(entry.addr, entry.reset);
  endtask

  task automatic test_reg_rw();
    logic [15:0] unmapped[$];
    logic [31:0] unique_values[int];

    // Writable registers, CTRL last
    foreach (registers[i]) begin
      if (registers[i].access inside {ACCESS_RW, ACCESS_RW_IDLE, ACCESS_SHADOW} && registers[i].addr != AMV_REG_CTRL) begin
        $display("reg_rw: %s", registers[i].name);
        exercise_register(registers[i]);
      end
    end
    $display("reg_rw: CTRL");
    exercise_register(registers[find_register(AMV_REG_CTRL)]);
    reg_write(AMV_REG_CTRL, 32'h0);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 100, "idle after CTRL cleared");

    // Read-only registers refuse writes and keep their values
    $display("reg_rw: read-only registers");
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_RO) begin
        apb.write_expect(registers[i].addr, ~registers[i].reset, 4'hF, 1'b1);
        apb.read_expect(registers[i].addr, registers[i].reset, registers[i].reset_mask, 1'b0);
      end
    end

    // IRQ_STATUS takes writes of ones without setting anything
    apb.write_expect(AMV_REG_IRQ_STATUS, ALL, 4'hF, 1'b0);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, ALL);

    // Unmapped addresses, then no register may have changed
    $display("reg_rw: unmapped addresses and aliasing");
    foreach (registers[i]) begin
      if (registers[i].access inside {ACCESS_RW, ACCESS_RW_IDLE, ACCESS_SHADOW} && registers[i].addr != AMV_REG_CTRL && registers[i].addr != AMV_REG_COMMIT) begin
        unique_values[i] = $urandom();
        reg_write(registers[i].addr, unique_values[i]);
      end
    end
    unmapped_addresses(unmapped);
    foreach (unmapped[i]) begin
      apb.read_expect(unmapped[i], 32'h0, ALL, 1'b1);
      apb.write_expect(unmapped[i], ALL, 4'hF, 1'b1);
    end
    foreach (unique_values[i]) reg_expect(registers[i].addr, unique_values[i], registers[i].mask);
    reg_expect(AMV_REG_CTRL, 32'h0, ALL);
    reg_expect(AMV_REG_COMMIT, 32'h0, ALL);
  endtask

  task automatic test_prog_window();
    int accepted_before;
    bit started;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic slverr;

    $display("prog_window: every word while disabled and idle");
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 10, "idle at start");
    for (int word = 0; word < 2 * AMV_PROG_DEPTH; word++) begin
      apb.write_expect(AMV_PROG_BASE + 16'(4 * word), 32'h0100_0000 + word, 4'hF, 1'b0);
    end

    $display("prog_window: reads give an error");
    apb.read_expect(AMV_PROG_BASE, 32'h0, ALL, 1'b1);
    apb.read_expect(AMV_PROG_BASE + 16'h4, 32'h0, ALL, 1'b1);
    apb.read_expect(16'h1400, 32'h0, ALL, 1'b1);
    apb.read_expect(AMV_PROG_LAST, 32'h0, ALL, 1'b1);

    $display("prog_window: refused while enabled");
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_ENABLE_BIT);
    apb.write_expect(AMV_PROG_BASE, 32'h1, 4'hF, 1'b1);
    apb.write_expect(AMV_PROG_BASE + 16'h4, 32'h2, 4'hF, 1'b1);
    apb.write_expect(AMV_PROG_LAST, 32'h3, 4'hF, 1'b1);
    reg_write(AMV_REG_CTRL, (32'h1 << AMV_CTRL_ENABLE_BIT) | (32'h1 << AMV_CTRL_STOP_BIT));
    apb.write_expect(AMV_PROG_BASE + 16'h10, 32'h4, 4'hF, 1'b1);

    $display("prog_window: accepted again once disabled");
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_STOP_BIT);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 100, "idle with STOP alone");
    apb.write_expect(AMV_PROG_BASE + 16'h10, 32'h4, 4'hF, 1'b0);
    reg_write(AMV_REG_CTRL, 32'h0);
    apb.write_expect(AMV_PROG_LAST, 32'h5, 4'hF, 1'b0);

    $display("prog_window: refused while disabled but busy");
    prepare_slot(1);
    start_slots(started);
    if (started) begin
      reg_write(AMV_REG_CTRL, 32'h0);
      reg_read(AMV_REG_STATUS, status_before);
      apb.write(AMV_PROG_BASE + 16'h8, 32'h6, 4'hF, slverr);
      reg_read(AMV_REG_STATUS, status_after);
      if (!status_before[AMV_STATUS_IDLE_BIT] && !status_after[AMV_STATUS_IDLE_BIT]) begin
        if (slverr !== 1'b1) fail("program window write while busy was not refused");
      end else begin
        fail("the slot ended too soon to test a program write while busy");
      end
    end
  endtask

  task automatic test_scratch_lock();
    bit started;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic slverr;

    $display("scratch_lock: writable while disabled");
    reg_write(AMV_REG_SCRATCH_LO, 32'h1234_5000);
    reg_write(AMV_REG_SCRATCH_HI, 32'h0000_00A5);
    reg_expect(AMV_REG_SCRATCH_LO, 32'h1234_5000, 32'hFFFF_F000);
    reg_expect(AMV_REG_SCRATCH_HI, 32'h0000_00A5, 32'h0000_00FF);

    $display("scratch_lock: refused while enabled");
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_ENABLE_BIT);
    apb.write_expect(AMV_REG_SCRATCH_LO, 32'hFEDC_B000, 4'hF, 1'b1);
    apb.write_expect(AMV_REG_SCRATCH_HI, 32'h0000_005A, 4'hF, 1'b1);
    apb.write_expect(AMV_REG_SCRATCH_LO, 32'hFEDC_B000, 4'h8, 1'b1);
    reg_expect(AMV_REG_SCRATCH_LO, 32'h1234_5000, 32'hFFFF_F000);
    reg_expect(AMV_REG_SCRATCH_HI, 32'h0000_00A5, 32'h0000_00FF);
    reg_write(AMV_REG_CTRL, (32'h1 << AMV_CTRL_ENABLE_BIT) | (32'h1 << AMV_CTRL_STOP_BIT));
    apb.write_expect(AMV_REG_SCRATCH_LO, 32'hFEDC_B000, 4'hF, 1'b1);
    reg_expect(AMV_REG_SCRATCH_LO, 32'h1234_5000, 32'hFFFF_F000);

    $display("scratch_lock: writable again once disabled");
    reg_write(AMV_REG_CTRL, 32'h0);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 100, "idle after disable");
    reg_write(AMV_REG_SCRATCH_LO, 32'h0ABC_D000);
    reg_write(AMV_REG_SCRATCH_HI, 32'h0000_0012);
    reg_expect(AMV_REG_SCRATCH_LO, 32'h0ABC_D000, 32'hFFFF_F000);
    reg_expect(AMV_REG_SCRATCH_HI, 32'h0000_0012, 32'h0000_00FF);

    $display("scratch_lock: refused while disabled but busy");
    prepare_slot(1);
    start_slots(started);
    if (started) begin
      reg_write(AMV_REG_CTRL, 32'h0);
      reg_read(AMV_REG_STATUS, status_before);
      apb.write(AMV_REG_SCRATCH_LO, 32'h7777_7000, 4'hF, slverr);
      reg_read(AMV_REG_STATUS, status_after);
      if (!status_before[AMV_STATUS_IDLE_BIT] && !status_after[AMV_STATUS_IDLE_BIT]) begin
        if (slverr !== 1'b1) fail("SCRATCH_LO write while busy was not refused");
        reg_expect(AMV_REG_SCRATCH_LO, SCRATCH_BASE[31:0], 32'hFFFF_F000);
      end else begin
        fail("the slot ended too soon to test a scratch write while busy");
      end
    end
  endtask

  task automatic test_irq();

    $display("irq: enables alone raise nothing");
    reg_write(AMV_REG_IRQ_ENABLE, 32'h3FF);
    check_irq(1'b0, "all enabled, no status");

    $display("irq: STOPPED while masked");
    reg_write(AMV_REG_IRQ_ENABLE, 32'h0);
    reg_write(AMV_REG_CTRL, (32'h1 << AMV_CTRL_ENABLE_BIT) | (32'h1 << AMV_CTRL_STOP_BIT));
    reg_poll(AMV_REG_IRQ_STATUS, STOPPED, STOPPED, 200, "STOPPED after CTRL.STOP");
    reg_expect(AMV_REG_STATUS, 32'h1, 32'h1 << AMV_STATUS_IDLE_BIT);
    check_irq(1'b0, "STOPPED set, masked");

    $display("irq: enable gating");
    reg_write(AMV_REG_IRQ_ENABLE, STOPPED);
    check_irq(1'b1, "STOPPED set and enabled");
    reg_write(AMV_REG_IRQ_ENABLE, 32'h3FF & ~STOPPED);
    check_irq(1'b0, "STOPPED set, other bits enabled");
    reg_write(AMV_REG_IRQ_ENABLE, STOPPED);
    check_irq(1'b1, "STOPPED enabled again");

    $display("irq: write one to clear");
    reg_write(AMV_REG_IRQ_STATUS, 32'h0);
    reg_expect(AMV_REG_IRQ_STATUS, STOPPED, STOPPED);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF & ~STOPPED);
    reg_expect(AMV_REG_IRQ_STATUS, STOPPED, STOPPED);
    check_irq(1'b1, "other bits written");
    apb.write_expect(AMV_REG_IRQ_STATUS, STOPPED, 4'h2, 1'b0);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, STOPPED);
    check_irq(1'b0, "STOPPED cleared");
    reg_write(AMV_REG_CTRL, 32'h0);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 100, "idle after disable");

    $display("irq: CONFIG_ERROR from a view size below 64x32");
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
    prepare_slot(1);
    reg_write(AMV_REG_IN_SIZE, {5'd0, 11'd180, 5'd0, 11'd32});
    reg_write(AMV_REG_COMMIT, 32'h1);
    reg_write(AMV_REG_IRQ_ENABLE, CONFIG_ERROR);
    check_irq(1'b0, "before enable");
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_ENABLE_BIT);
    reg_poll(AMV_REG_IRQ_STATUS, CONFIG_ERROR, CONFIG_ERROR, 200, "CONFIG_ERROR");
    reg_expect(AMV_REG_ERROR_INFO, 32'h0000_0100, 32'h0000_FF00);
    check_irq(1'b1, "CONFIG_ERROR enabled");
    reg_write(AMV_REG_CTRL, 32'h0);
    reg_write(AMV_REG_IRQ_STATUS, CONFIG_ERROR);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, CONFIG_ERROR);
    check_irq(1'b0, "CONFIG_ERROR cleared");
  endtask

  // One out-of-range field at a time, each after a core reset
  // Start a configuration case from a core reset, after the AXI port has drained where asked
  task automatic config_prepare(input bit drain, input string what = "");
    @(posedge clk);
    core_reset(4);
    if (drain) wait_axi_idle(10000, what);
    prepare_slot(1);
  endtask

  // Check that a set with one field out of range is refused with its code and starts no slot
  task automatic config_refused(input config_case_t entry, input bit drain);
    $display("config_error: %s, code %0d", entry.what, entry.code);
    config_prepare(drain, entry.what);
    reg_write(entry.addr, entry.value);
    reg_write(AMV_REG_COMMIT, 32'h1);
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_ENABLE_BIT);
    reg_poll(AMV_REG_IRQ_STATUS, CONFIG_ERROR, CONFIG_ERROR, 200, entry.what);
    reg_expect(AMV_REG_ERROR_INFO, 32'(entry.code) << 8, 32'h0000_FF00);
    reg_expect(AMV_REG_STATUS, 32'h0, 32'h1 << AMV_STATUS_BUSY_BIT);
  endtask

  // Commit the prepared set and check that its slot starts without a configuration error
  task automatic config_accepted();
    bit started;
    reg_write(AMV_REG_COMMIT, 32'h1);
    start_slots(started);
    idle_cycles(200);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, CONFIG_ERROR);
    reg_expect(AMV_REG_ERROR_INFO, 32'h0, 32'h0000_FF00);
    reg_expect(AMV_REG_STATUS, 32'h1 << AMV_STATUS_BUSY_BIT, 32'h1 << AMV_STATUS_BUSY_BIT);
  endtask

  task automatic test_config_error();
    config_case_t cases[$];

    cases.push_back('{AMV_REG_IN_SIZE, {5'd0, 11'd180, 5'd0, 11'd1921}, 1, "view width 1921"});
    cases.push_back('{AMV_REG_IN_SIZE, {5'd0, 11'd1081, 5'd0, 11'd320}, 1, "view height 1081"});
    cases.push_back('{AMV_REG_IN_SIZE, {5'd0, 11'd180, 5'd0, 11'd63}, 1, "view width 63"});
    cases.push_back('{AMV_REG_IN_SIZE, {5'd0, 11'd31, 5'd0, 11'd320}, 1, "view height 31"});
    cases.push_back('{AMV_REG_GRID_SIZE, {9'd0, 7'd18, 8'd0, 8'd1}, 2, "grid columns 1"});
    cases.push_back('{AMV_REG_GRID_SIZE, {9'd0, 7'd18, 8'd0, 8'd193}, 2, "grid columns 193"});
    cases.push_back('{AMV_REG_GRID_SIZE, {9'd0, 7'd1, 8'd0, 8'd32}, 2, "grid rows 1"});
    cases.push_back('{AMV_REG_GRID_SIZE, {9'd0, 7'd109, 8'd0, 8'd32}, 2, "grid rows 109"});
    cases.push_back('{AMV_REG_LATTICE, {16'd0, 4'd0, 4'd0, 4'd1, 4'd1}, 3, "lattice N 0"});
    cases.push_back('{AMV_REG_LATTICE, {16'd0, 4'd10, 4'd0, 4'd1, 4'd3}, 3, "lattice N 10"});
    cases.push_back('{AMV_REG_LATTICE, {16'd0, 4'd9, 4'd0, 4'd1, 4'd3}, 3, "lattice A 3, N 9"});
    cases.push_back('{AMV_REG_PANEL_SIZE, {4'd0, 12'd360, 4'd0, 12'd3841}, 6, "panel width 3841"});
    cases.push_back('{AMV_REG_PANEL_SIZE, {4'd0, 12'd2161, 4'd0, 12'd640}, 6, "panel height 2161"});
    cases.push_back('{AMV_REG_VIEW_CFG, {16'h1000, 12'd0, 4'd0}, 7, "view count 0"});
    cases.push_back('{AMV_REG_VIEW_CFG, {16'h1000, 12'd0, 4'd10}, 7, "view count 10"});
    cases.push_back('{AMV_REG_OUT_DELAY, {10'd0, 6'd24, 10'd0, 6'd12}, 5, "margin 24 rows"});

    foreach (cases[i]) config_refused(cases[i], 1'b0);

    // Only the inline build limits SIGMA2_DISP
    $display("config_error: SIGMA2_DISP 0xFFFF and a margin of 23 rows, accepted");
    config_prepare(1'b0);
    reg_write(AMV_REG_SIGMA2_DISP, 32'hFFFF);
    reg_write(AMV_REG_OUT_DELAY, {10'd0, 6'd23, 10'd0, 6'd12});
    config_accepted();

    // The largest horizontal panel step is accepted
    $display("config_error: horizontal panel step 0x%h, accepted", PANEL_STEP_X_MAX);
    config_prepare(1'b0);
    reg_write(AMV_REG_PANEL_STEP, {16'h2000, PANEL_STEP_X_MAX});
    config_accepted();

    // Horizontal panel steps above the limit, each after the port has drained, so that a slot
    // started against the check leaves the other cases alone
    cases.delete();
    cases.push_back('{AMV_REG_PANEL_STEP, {16'h2000, PANEL_STEP_X_MAX + 16'd1}, 9,
                      "horizontal panel step one above the limit"});
    cases.push_back('{AMV_REG_PANEL_STEP, {16'h2000, 16'hA000}, 9, "horizontal panel step 10"});
    foreach (cases[i]) config_refused(cases[i], 1'b1);

    @(posedge clk);
    core_reset(4);
    wait_axi_idle(10000, "after the last case");
  endtask

  task automatic test_commit();
    bit started;

    $display("commit: set, withdraw and clear by a shadow write");
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
    reg_write(AMV_REG_COMMIT, PENDING);
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    reg_write(AMV_REG_COMMIT, 32'h0);
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);

    // Every shadow register clears PENDING, with any strobe
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_SHADOW) begin
        reg_write(AMV_REG_COMMIT, PENDING);
        apb.write_expect(registers[i].addr, registers[i].reset, 4'(1 << (i % 4)), 1'b0);
        reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
      end
    end

    // Other writable registers leave it set
    reg_write(AMV_REG_COMMIT, PENDING);
    foreach (registers[i]) begin
      if (registers[i].access inside {ACCESS_RW, ACCESS_RW_IDLE, ACCESS_W1C} && registers[i].addr != AMV_REG_COMMIT) begin
        reg_write(registers[i].addr, registers[i].reset);
      end
    end
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    reg_write(AMV_REG_COMMIT, 32'h0);

    $display("commit: taken at the first slot start");
    prepare_slot(1);
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0000_0001, 32'h00FF_0007);
    start_slots(started);
    reg_poll(AMV_REG_COMMIT, 32'h0, PENDING, 50, "PENDING cleared at slot start");
    reg_expect(AMV_REG_DESC_STATUS, 32'h0001_0000, 32'h00FF_0007);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, 32'h1 << AMV_IRQ_CONFIG_ERROR_BIT);

    $display("commit: held while no slot starts");
    reg_write(AMV_REG_COMMIT, PENDING);
    idle_cycles(100);
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
  endtask

  task automatic test_desc_queue();
    bit started;

    $display("desc_queue: fill to four while disabled");
    reg_expect(AMV_REG_DESC_STATUS, 32'h0, 32'h0000_0007);
    for (int i = 1; i <= AMV_DESC_DEPTH; i++) begin
      stage_descriptor(i);
      apb.write_expect(AMV_REG_DESC_PUSH, i == 3 ? 32'h1 << AMV_DESC_FLUSH_BIT : 32'h0, 4'hF, 1'b0);
      reg_expect(AMV_REG_DESC_STATUS, 32'(i), 32'h0000_0007);
      reg_expect(AMV_REG_STATUS, i == AMV_DESC_DEPTH ? FULL : 32'h0, FULL);
    end

    $display("desc_queue: staging kept, fifth push refused");
    reg_expect(AMV_REG_DESC_IN_LO, INPUT_BASE[31:0] + 32'h8_0000 * AMV_DESC_DEPTH, ALL);
    reg_expect(AMV_REG_DESC_OUT_STRIDE, OUTPUT_STRIDE, ALL);
    apb.write_expect(AMV_REG_DESC_PUSH, 32'h0, 4'hF, 1'b1);
    apb.write_expect(AMV_REG_DESC_PUSH, 32'h1 << AMV_DESC_FLUSH_BIT, 4'hF, 1'b1);
    reg_expect(AMV_REG_DESC_STATUS, 32'(AMV_DESC_DEPTH), 32'h00FF_FF07);
    reg_expect(AMV_REG_STATUS, FULL, FULL);

    $display("desc_queue: a slot start takes one");
    write_scratch();
    default_config();
    write_config();
    reg_write(AMV_REG_COMMIT, 32'h1);
    start_slots(started);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0001_0003, 32'h00FF_0007);
    reg_expect(AMV_REG_STATUS, 32'h0, FULL);
    apb.write_expect(AMV_REG_DESC_PUSH, 32'h0, 4'hF, 1'b0);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0001_0004, 32'h00FF_0007);
    apb.write_expect(AMV_REG_DESC_PUSH, 32'h0, 4'hF, 1'b1);
    reg_expect(AMV_REG_STATUS, FULL, FULL);

    $display("desc_queue: a core reset empties it");
    @(posedge clk);
    core_reset(8);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, FULL);
    wait_axi_idle(20000, "after the reset");
  endtask

  // Start traffic and wait until the AXI port has transactions outstanding
  task automatic start_traffic(input string what, input bit with_scratch);
    bit started;
    int waited = 0;
    int requests_before = dram.ar_count + dram.aw_count;
    if (with_scratch) prepare_slot(2);
    else prepare_slot_config(2);
    start_slots(started);
    while (dram.ar_count + dram.aw_count < requests_before + 4 || dram.outstanding() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 50000) begin
        fail($sformatf("%s: no AXI traffic after %0d cycles (%0d reads, %0d writes)", what, waited,
                       dram.ar_count, dram.aw_count));
        break;
      end
    end
    $display("core_reset: %s with %0d transactions outstanding, %0d reads and %0d writes so far",
             what, dram.outstanding(), dram.ar_count, dram.aw_count);
  endtask

  task automatic check_after_core_reset(input string what);
    reg_expect(AMV_REG_CTRL, 32'h0, ALL);
    reg_expect(AMV_REG_COMMIT, 32'h0, ALL);
    reg_expect(AMV_REG_IRQ_ENABLE, 32'h0, ALL);
    reg_expect(AMV_REG_SCRATCH_LO, 32'h0, ALL);
    reg_expect(AMV_REG_DESC_IN_LO, 32'h0, ALL);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0, ALL);
    reg_expect(AMV_REG_LAMBDA_T, AMV_FP_ZERO, ALL);
    reg_expect(AMV_REG_IN_SIZE, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, 32'hE);
    reg_poll(AMV_REG_STATUS, 32'h1, ALL, 5000, {what, ": STATUS back to idle"});
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, ALL);
    wait_axi_idle(20000, what);
  endtask

  task automatic test_core_reset();
    logic [31:0] data;
    logic slverr;
    longint reset_release;
    longint done_edge;

    // Keep responses slow so that the reset meets transactions in flight
    dram.read_latency_min = 50;
    dram.read_latency_max = 400;
    dram.write_latency_min = 50;
    dram.write_latency_max = 400;
    preload_input(2);

    $display("core_reset: reset during an APB read and AXI traffic");
    start_traffic("first reset", 1'b1);
    fork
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
            core_reset(16);
          end
        join
        reset_release = release_cycle;
      end
    join
    apb_done_edge(reset_release, done_edge);
    if (done_edge != 3) begin
      fail($sformatf("interrupted APB read ended at edge %0d after the reset, expected edge 3",
                     done_edge));
    end
    if (slverr !== 1'b1 || data !== 32'h0) begin
      fail($sformatf("interrupted APB read returned 0x%h with pslverr %b, expected zero with pslverr",
                     data, slverr));
    end
    check_after_core_reset("first reset");

    $display("core_reset: write in the first cycle after the reset");
    start_traffic("second reset", 1'b1);
    @(posedge clk);
    core_reset(8);
    reset_release = release_cycle;
    apb.write(AMV_REG_WDOG_BUDGET, 32'h1234_5678, 4'hF, slverr);
    apb_done_edge(reset_release, done_edge);
    if (slverr !== 1'b0) fail("first write after the reset gave pslverr");
    if (done_edge != 5) begin
      fail($sformatf("first write after the reset ended at edge %0d, expected edge 5", done_edge));
    end
    reg_expect(AMV_REG_WDOG_BUDGET, 32'h1234_5678, ALL);

    // Start a slot again at once; its requests must wait for the drain. The scratch
    // registers stay at zero because they refuse writes until the port is idle.
    $display("core_reset: restart while the port drains, %0d outstanding", dram.outstanding());
    reg_write(AMV_REG_WDOG_BUDGET, 32'h0);
    start_traffic("third reset", 1'b0);

    $display("core_reset: read in the first cycle after the reset");
    @(posedge clk);
    core_reset(3);
    reset_release = release_cycle;
    apb.read(AMV_REG_ID, data, slverr);
    if (slverr !== 1'b0 || data !== AMV_ID_VALUE) begin
      fail($sformatf("first read after the reset returned 0x%h with pslverr %b", data, slverr));
    end
    apb_done_edge(reset_release, done_edge);
    if (done_edge != 5) begin
      fail($sformatf("first read after the reset ended at edge %0d, expected edge 5", done_edge));
    end
    check_after_core_reset("third reset");
    dram.check_idle();
  endtask

  task automatic test_por();
    $display("por: power-on reset with the port idle");
    reg_write(AMV_REG_IRQ_ENABLE, 32'h3FF);
    reg_write(AMV_REG_LAMBDA_PT, AMV_FP_ONE);
    reg_write(AMV_REG_SCRATCH_LO, 32'h8000_0000);
    wait_axi_idle(1000, "before the power-on reset");
    power_on_reset(6);
    apb.read_expect(AMV_REG_ID, AMV_ID_VALUE, ALL, 1'b0);
    check_reset_values("after the second power-on reset");
  endtask

  //----------------------------------------------------------------------------
  // End-to-end tests, with expected files from dv/tb/gen_e2e.py in the build folder

  localparam logic [31:0] FRAME_DONE = 32'h1 << AMV_IRQ_FRAME_DONE_BIT;
  localparam logic [31:0] SOLVE_FAIL = 32'h1 << AMV_IRQ_SOLVE_FAIL_BIT;
  localparam logic [31:0] TRUNCATED = 32'h1 << AMV_IRQ_TRUNCATED_BIT;
  localparam logic [31:0] AXI_ERROR = 32'h1 << AMV_IRQ_AXI_ERROR_BIT;
  localparam logic [31:0] SCENE_CUT_BIT = 32'h1 << AMV_IRQ_SCENE_CUT_BIT;
  localparam logic [31:0] WARP_VALID = 32'h1 << AMV_STATUS_WARP_VALID_BIT;
  localparam logic [31:0] ENABLE = 32'h1 << AMV_CTRL_ENABLE_BIT;
  localparam logic [31:0] ANALYSIS_ERRORS = TRUNCATED | AXI_ERROR | CONFIG_ERROR;
  localparam logic [31:0] ERRORS = ANALYSIS_ERRORS | SOLVE_FAIL | (32'h1 << AMV_IRQ_DEADLINE_BIT)
      | (32'h1 << AMV_IRQ_LATE_BIT);
  localparam longint SLOT_CYCLES = 2_000_000;
  localparam longint RENDER_SLOT_CYCLES = 4_000_000;
  localparam longint RENDER_START_CYCLES = 200_000;
  localparam longint E2E_TIMEOUT = 14_000_000;
  localparam int WARP_ROWS = AMV_WARP_ROWS_PADDED;
  localparam int HALF_PIXEL = 1 << (AMV_WARP_FRAC - 1);

  typedef struct {
    bit flush;
    logic [39:0] in_addr;
    logic [31:0] in_stride;
    logic [39:0] out_addr;
    logic [31:0] out_stride;
    bit top_bottom;
  } e2e_slot_t;

  bit timeout_given = 1'b0;
  longint e2e_meta[string];
  e2e_slot_t e2e_slots[$];
  logic [39:0] e2e_scratch;
  logic [31:0] e2e_format;
  int e2e_cols;
  int e2e_rows;
  int reads_by_id[16];

  // Count the read bursts of each client
  always @(posedge clk) begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) reads_by_id[axi_arid]++;
  end

  function automatic int e2e_open(input string name);
    int fd = $fopen({build_dir, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s, which dv/tb/gen_e2e.py %s %s writes", build_dir,
                                name, build_dir, test_name));
    return fd;
  endfunction

  // Next line that is neither empty nor a comment
  function automatic bit e2e_line(input int fd, output string line);
    while ($fgets(line, fd) != 0) begin
      if (line.len() > 1 && line.substr(0, 1) != "//") return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void e2e_read_words(input string name, ref logic [255:0] words[$]);
    int fd;
    string line;
    logic [255:0] value;
    words.delete();
    fd = e2e_open(name);
    if (fd == 0) return;
    while (e2e_line(fd, line)) if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    $fclose(fd);
  endfunction

  function automatic void e2e_read_words32(input string name, ref logic [31:0] words[$]);
    int fd;
    string line;
    logic [31:0] value;
    words.delete();
    fd = e2e_open(name);
    if (fd == 0) return;
    while (e2e_line(fd, line)) if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    $fclose(fd);
  endfunction

  function automatic longint meta(input string key);
    if (!e2e_meta.exists(key)) begin
      fail($sformatf("meta.txt has no %s", key));
      return 0;
    end
    return e2e_meta[key];
  endfunction

  // Read the expected files' summary, the descriptors and the DRAM preload
  function automatic void e2e_load();
    int fd;
    string key;
    string line;
    longint value;
    logic [39:0] address;
    logic [255:0] beat;
    int beats = 0;
    e2e_slot_t entry;

    fd = e2e_open("meta.txt");
    if (fd != 0) begin
      while ($fscanf(fd, "%s %d", key, value) == 2) e2e_meta[key] = value;
      $fclose(fd);
    end
    e2e_scratch = 40'(meta("scratch"));
    e2e_cols = int'(meta("grid_cols"));
    e2e_rows = int'(meta("grid_rows"));

    fd = e2e_open("slots.txt");
    if (fd != 0) begin
      while (e2e_line(fd, line)) begin
        if ($sscanf(line, "%h %h %h %h %h %h", entry.flush, entry.in_addr, entry.in_stride,
                    entry.out_addr, entry.out_stride, entry.top_bottom) == 6) begin
          e2e_slots.push_back(entry);
        end
      end
      $fclose(fd);
    end

    fd = e2e_open("dram.txt");
    if (fd != 0) begin
      while (e2e_line(fd, line)) begin
        if ($sscanf(line, "%h %h", address, beat) == 2) begin
          dram.write_word(address, beat);
          beats++;
        end
      end
      $fclose(fd);
    end
    $display("e2e: %0d descriptors, %0d beats preloaded, scratch at 0x%h", e2e_slots.size(), beats,
             e2e_scratch);
  endfunction

  // Random ready on every channel and long, varying latencies
  function automatic void e2e_slow_dram();
    dram.aw_ready_percent = 60;
    dram.w_ready_percent = 60;
    dram.ar_ready_percent = 60;
    dram.r_valid_percent = 70;
    dram.read_latency_min = 8;
    dram.read_latency_max = 120;
    dram.write_latency_min = 4;
    dram.write_latency_max = 100;
  endfunction

  // Scratch base, microcode, shadow set and commit, then enable
  task automatic e2e_configure();
    logic [255:0] program_words[$];
    int fd;
    string line;
    logic [15:0] offset;
    logic [31:0] value;

    reg_write(AMV_REG_SCRATCH_LO, e2e_scratch[31:0]);
    reg_write(AMV_REG_SCRATCH_HI, {24'd0, e2e_scratch[39:32]});
    e2e_read_words("program.hex", program_words);
    foreach (program_words[i]) begin
      reg_write(AMV_PROG_BASE + 16'(8 * i), program_words[i][31:0]);
      reg_write(AMV_PROG_BASE + 16'(8 * i + 4), program_words[i][63:32]);
    end

    fd = e2e_open("registers.txt");
    if (fd != 0) begin
      while (e2e_line(fd, line)) begin
        if ($sscanf(line, "%h %h", offset, value) == 2) begin
          reg_write(offset, value);
          if (offset == AMV_REG_IN_FORMAT) e2e_format = value;
        end
      end
      $fclose(fd);
    end
    reg_write(AMV_REG_COMMIT, PENDING);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
    reg_write(AMV_REG_CTRL, ENABLE);
    $display("e2e: %0d instructions and the shadow set written, block enabled",
             program_words.size());
  endtask

  task automatic e2e_setup();
    if (!timeout_given) timeout_cycles = E2E_TIMEOUT;
    e2e_slow_dram();
    e2e_load();
    e2e_configure();
  endtask

  // Queue one descriptor, changing the packing first where it differs
  task automatic e2e_push(input int slot);
    e2e_slot_t entry = e2e_slots[slot];
    if (!entry.flush && entry.top_bottom != e2e_format[AMV_FMT_TOP_BOTTOM_BIT]) begin
      e2e_format[AMV_FMT_TOP_BOTTOM_BIT] = entry.top_bottom;
      reg_write(AMV_REG_IN_FORMAT, e2e_format);
      reg_write(AMV_REG_COMMIT, PENDING);
    end
    reg_write(AMV_REG_DESC_IN_LO, entry.in_addr[31:0]);
    reg_write(AMV_REG_DESC_IN_HI, {24'd0, entry.in_addr[39:32]});
    reg_write(AMV_REG_DESC_IN_STRIDE, entry.in_stride);
    reg_write(AMV_REG_DESC_OUT_LO, entry.out_addr[31:0]);
    reg_write(AMV_REG_DESC_OUT_HI, {24'd0, entry.out_addr[39:32]});
    reg_write(AMV_REG_DESC_OUT_STRIDE, entry.out_stride);
    reg_write(AMV_REG_DESC_PUSH, entry.flush ? 32'h1 << AMV_DESC_FLUSH_BIT : 32'h0);
    if (entry.flush) $display("e2e: slot %0d queued, flush", slot);
    else begin
      $display("e2e: slot %0d queued, input 0x%h, %s", slot, entry.in_addr,
               entry.top_bottom ? "top/bottom" : "side-by-side");
    end
  endtask

  // Wait for FRAME_DONE and clear it
  task automatic e2e_wait_slot(input int slot, input longint max_cycles, output bit done);
    longint start = cycle;
    logic [31:0] status;
    done = 1'b0;
    while (cycle - start < max_cycles) begin
      idle_cycles(200);
      reg_read(AMV_REG_IRQ_STATUS, status);
      if (status & FRAME_DONE) begin
        done = 1'b1;
        break;
      end
    end
    if (done) begin
      reg_write(AMV_REG_IRQ_STATUS, FRAME_DONE);
      $display("e2e: slot %0d finished after %0d cycles", slot, cycle - start);
    end else begin
      fail($sformatf("slot %0d did not finish within %0d cycles", slot, max_cycles));
    end
  endtask

  // Wait until CNT_SOLVE_CYCLES leaves its old value, which it does at the end of a solve
  task automatic e2e_wait_solve(input logic [31:0] previous, input longint max_cycles,
                                output logic [31:0] solve_cycles);
    longint start = cycle;
    solve_cycles = previous;
    while (solve_cycles == previous && cycle - start < max_cycles) begin
      idle_cycles(200);
      reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);
    end
    if (solve_cycles == previous) fail($sformatf("no solve ended within %0d cycles", max_cycles));
    else $display("e2e: solve ended, CNT_SOLVE_CYCLES %0d", solve_cycles);
  endtask

  task automatic e2e_expect_no_errors(input string what, input logic [31:0] mask);
    logic [31:0] status;
    reg_read(AMV_REG_IRQ_STATUS, status);
    if (status & mask) fail($sformatf("%s: IRQ_STATUS 0x%h has error bits", what, status));
  endtask

  // Fail at once when the render stage has not read any texture soon after its slot start
  task automatic e2e_wait_render(input int slot, output bit started);
    longint start = cycle;
    int reads_before = reads_by_id[AMV_RID_TEXTURE];
    while (reads_by_id[AMV_RID_TEXTURE] == reads_before && cycle - start < RENDER_START_CYCLES) begin
      idle_cycles(100);
    end
    started = reads_by_id[AMV_RID_TEXTURE] != reads_before;
    if (started) $display("e2e: slot %0d read its first texture burst after %0d cycles", slot, cycle - start);
    else fail($sformatf("slot %0d read no texture within %0d cycles, so no frame is rendered", slot, RENDER_START_CYCLES));
  endtask

  // Both views' bin words of one frame, and its match count
  task automatic e2e_check_bins(input string name);
    logic [255:0] expected[$];
    int set_index = int'(meta({"bins_", name, "_set"}));
    for (int view = 0; view < 2; view++) begin
      logic [39:0] base = e2e_scratch + AMV_SCR_BIN_BLOCK * 40'(2 * set_index + view);
      int wrong = 0;
      int used = 0;
      e2e_read_words($sformatf("bins_%s_v%0d.hex", name, view), expected);
      if (expected.size() != e2e_cols * e2e_rows) begin
        fail($sformatf("bins_%s_v%0d.hex holds %0d words", name, view, expected.size()));
      end
      foreach (expected[k]) begin
        logic [255:0] got = dram.read_word(base + 40'(AMV_BIN_BYTES * k));
        if (expected[k] != 0) used++;
        if (got !== expected[k]) begin
          if (wrong < 4) begin
            $display("e2e: %s view %0d vertex %0d (column %0d, row %0d) at 0x%h:\n  got      %h\n  expected %h",
                     name, view, k, k / e2e_rows, k % e2e_rows, base + 40'(AMV_BIN_BYTES * k), got,
                     expected[k]);
          end
          wrong++;
        end
      end
      $display("e2e: frame %s view %0d, bin set %0d: %0d words, %0d in use, %0d wrong", name, view,
               set_index, expected.size(), used, wrong);
      if (wrong != 0) fail($sformatf("%0d bin words of frame %s view %0d differ", wrong, name, view));
    end
    reg_expect(AMV_REG_CNT_MATCHES, 32'(meta({"bins_", name, "_matches"})), ALL);
  endtask

  // Every word of the warp slot bit for bit, and each vertex against the float64 solve
  task automatic e2e_check_warp(input string name, input bit near_grid);
    logic [31:0] expected[$];
    logic [31:0] reference[$];
    int slot = int'(meta({"warp_", name, "_slot"}));
    int wrong = 0;
    int vertices = e2e_cols * e2e_rows;
    int misses = 0;
    int far = 0;
    real share;
    e2e_read_words32({"warp_", name, ".hex"}, expected);
    e2e_read_words32({"ref_", name, ".hex"}, reference);
    if (expected.size() != AMV_PROBLEMS * e2e_cols * WARP_ROWS || reference.size() != AMV_PROBLEMS * vertices) begin
      fail($sformatf("warp files of %s hold %0d and %0d words", name, expected.size(), reference.size()));
      return;
    end
    for (int problem = 0; problem < AMV_PROBLEMS; problem++) begin
      logic [39:0] base = e2e_scratch + AMV_SCR_WARP + AMV_SCR_WARP_SLOT * 40'(slot)
          + AMV_SCR_WARP_PROBLEM * 40'(problem);
      for (int column = 0; column < e2e_cols; column++) begin
        for (int row = 0; row < WARP_ROWS; row++) begin
          logic [39:0] address = base + 40'(4 * (WARP_ROWS * column + row));
          logic [31:0] got = dram.read32(address);
          if (got !== expected[(problem * e2e_cols + column) * WARP_ROWS + row]) begin
            if (wrong < 8) begin
              $display("e2e: warp %s problem %0d column %0d row %0d at 0x%h is 0x%h, expected 0x%h",
                       name, problem, column, row, address, got,
                       expected[(problem * e2e_cols + column) * WARP_ROWS + row]);
            end
            wrong++;
          end
          if (row < e2e_rows) begin
            longint error = longint'($signed(got)) - longint'($signed(reference[problem * vertices + column * e2e_rows + row]));
            if (error > HALF_PIXEL || error < -HALF_PIXEL) begin
              if (misses < 20) begin
                $display("e2e: miss, warp %s problem %0d vertex (%0d, %0d): %.4f pixels, float64 %.4f",
                         name, problem, column, row, real'($signed(got)) / 4096.0,
                         real'($signed(reference[problem * vertices + column * e2e_rows + row])) / 4096.0);
              end
              misses++;
            end
            if ($signed(got) > HALF_PIXEL || $signed(got) < -HALF_PIXEL) far++;
          end
        end
      end
    end
    share = 100.0 * real'(AMV_PROBLEMS * vertices - misses) / real'(AMV_PROBLEMS * vertices);
    $display("e2e: warp %s in slot %0d: %0d words, %0d wrong, %0d of %0d vertices within 0.5 pixel of float64 (%.2f%%, target 99.9%%)",
             name, slot, expected.size(), wrong, AMV_PROBLEMS * vertices - misses,
             AMV_PROBLEMS * vertices, share);
    if (wrong != 0) fail($sformatf("%0d words of warp slot %0d differ from the model", wrong, slot));
    if (share < 99.9) fail($sformatf("warp %s: %.2f%% of vertices within 0.5 pixel", name, share));
    if (near_grid) begin
      $display("e2e: warp %s: %0d vertices more than 0.5 pixel off the regular grid", name, far);
      if (far != 0) fail($sformatf("warp %s: %0d vertices off the regular grid", name, far));
    end
  endtask

  task automatic read_sum(input logic [15:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 16'h4, high);
    value = longint'({high[15:0], low});
  endtask

  // Output frame against the bit-accurate model, subpixels against float64, weight sums
  task automatic e2e_check_output(input string name);
    logic [31:0] expected[$];
    logic [31:0] reference[$];
    logic [39:0] base = 40'(meta({"out_", name, "_address"}));
    int width = int'(meta("panel_w"));
    int height = int'(meta("panel_h"));
    int stride = int'(meta("output_stride"));
    int wrong = 0;
    int near = 0;
    real share;
    longint emitted;
    longint retired;
    longint late;
    longint early;
    longint discarded;

    e2e_read_words32({"out_", name, ".hex"}, expected);
    e2e_read_words32({"float_", name, ".hex"}, reference);
    if (expected.size() != width * height || reference.size() != width * height) begin
      fail($sformatf("output files of %s hold %0d and %0d pixels", name, expected.size(), reference.size()));
      return;
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        logic [39:0] address = base + 40'(y * stride + 4 * x);
        logic [31:0] got = dram.read32(address);
        int index = y * width + x;
        if (got !== expected[index]) begin
          if (wrong < 8) begin
            $display("e2e: output %s pixel (%0d, %0d) at 0x%h is 0x%h, expected 0x%h", name, x, y,
                     address, got, expected[index]);
          end
          wrong++;
        end
        for (int channel = 0; channel < 3; channel++) begin
          int code = int'(got[10*channel+:10]);
          int model = int'(reference[index][10*channel+:10]);
          if (code - model <= 2 && model - code <= 2) near++;
        end
      end
    end
    share = 100.0 * real'(near) / real'(3 * width * height);
    $display("e2e: output %s at 0x%h: %0d pixels, %0d wrong, %.3f%% of subpixels within 2 codes of float64 (target 99%%)",
             name, base, width * height, wrong, share);
    if (wrong != 0) fail($sformatf("%0d pixels of output frame %s differ from the model", wrong, name));
    if (share < 99.0) fail($sformatf("output %s: %.3f%% of subpixels within 2 codes", name, share));

    read_sum(AMV_REG_SUM_EMITTED_LO, emitted);
    read_sum(AMV_REG_SUM_RETIRED_LO, retired);
    read_sum(AMV_REG_SUM_LATE_LO, late);
    read_sum(AMV_REG_SUM_EARLY_LO, early);
    read_sum(AMV_REG_SUM_DISCARD_LO, discarded);
    $display("e2e: output %s weight: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d",
             name, emitted, retired, late, early, discarded);
    if (emitted != meta({"out_", name, "_emitted"})) begin
      fail($sformatf("output %s: emitted weight %0d, model %0d", name, emitted,
                     meta({"out_", name, "_emitted"})));
    end
    if (emitted != retired + late + early + discarded) fail($sformatf("output %s: weight sums do not add up", name));
  endtask

  task automatic test_e2e_bins();
    bit done;
    e2e_setup();
    for (int slot = 0; slot < 2; slot++) begin
      e2e_push(slot);
      e2e_wait_slot(slot, SLOT_CYCLES, done);
      if (!done) return;
      e2e_check_bins($sformatf("f%0d", slot));
      e2e_expect_no_errors($sformatf("slot %0d", slot), ANALYSIS_ERRORS);
    end
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd2, ALL);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'(meta("cuts")), ALL);
  endtask

  task automatic test_e2e_warp();
    bit done;
    logic [31:0] solve_cycles;
    e2e_setup();

    $display("e2e_warp: frame 0, analysis only");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    e2e_expect_no_errors("slot 0", ERRORS);
    reg_expect(AMV_REG_CNT_SOLVE_CYCLES, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, WARP_VALID);

    $display("e2e_warp: frame 1, and the solve of frame 0 without a previous warp");
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);
    $display("e2e_warp: CNT_SOLVE_CYCLES %0d for frame 0", solve_cycles);
    if (solve_cycles == 0) fail("CNT_SOLVE_CYCLES is zero after the first solve");
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID);

    // The slot also starts the render of frame 0, so the solve's end is taken from the counter
    $display("e2e_warp: frame 2, and the solve of frame 1 toward the warp of frame 0");
    e2e_push(2);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    $display("e2e_warp: CNT_SOLVE_CYCLES %0d for frame 1", solve_cycles);
    e2e_check_warp("f1", 1'b0);
    e2e_check_warp("f0", 1'b0);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'(meta("cuts")), ALL);
    e2e_expect_no_errors("after the second solve", ERRORS);
  endtask

  task automatic test_e2e_nomatch();
    bit done;
    logic [31:0] solve_cycles;
    e2e_setup();

    $display("e2e_nomatch: frame 0 from the clip");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    e2e_expect_no_errors("slot 0", ERRORS);

    $display("e2e_nomatch: a flat frame without features");
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'(meta("cuts")), ALL);
    reg_expect(AMV_REG_IRQ_STATUS, meta("cuts") != 0 ? SCENE_CUT_BIT : 32'h0, SCENE_CUT_BIT);
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);

    $display("e2e_nomatch: flush, solving the flat frame");
    e2e_push(2);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    e2e_check_warp("f1", 1'b1);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    e2e_expect_no_errors("after the solve", ERRORS);
  endtask

  task automatic test_e2e_frames();
    bit done;
    logic [31:0] solve_cycles;
    e2e_setup();

    for (int slot = 0; slot < 2; slot++) begin
      e2e_push(slot);
      e2e_wait_slot(slot, SLOT_CYCLES, done);
      if (!done) return;
      e2e_check_bins($sformatf("f%0d", slot));
    end
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);

    $display("e2e_frames: flush, solving frame 1 and rendering frame 0");
    e2e_push(2);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    e2e_check_warp("f1", 1'b0);
    e2e_wait_render(2, done);
    if (!done) return;
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f0");

    $display("e2e_frames: flush, rendering frame 1");
    e2e_push(3);
    e2e_wait_slot(3, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f1");
    reg_expect(AMV_REG_CNT_FRAMES_OUT, 32'd2, ALL);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0004_0200, 32'h00FF_FF07);
    e2e_expect_no_errors("after both output frames", ERRORS);
  endtask

  task automatic test_e2e_axi_error();
    bit done;
    logic [31:0] expected_info;

    e2e_setup();
    $display("e2e_axi_error: frame 0, then a flush whose first bin read returns DECERR");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    dram.arm_error_id(AMV_RID_FEED_BINS, AMV_AXI_RESP_DECERR, 1'b1, 1'b0, 1);
    reg_write(AMV_REG_IRQ_ENABLE, SOLVE_FAIL);
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    expected_info = {25'd0, AMV_AXI_RESP_DECERR, 1'b0, AMV_RID_FEED_BINS};
    reg_expect(AMV_REG_IRQ_STATUS, SOLVE_FAIL | AXI_ERROR, SOLVE_FAIL | AXI_ERROR | TRUNCATED);
    reg_expect(AMV_REG_ERROR_INFO, expected_info, 32'h0000_FF7F);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'd1, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, WARP_VALID);
    check_irq(1'b1, "SOLVE_FAIL enabled");

    $display("e2e_axi_error: stop, core reset and a frame whose first read returns SLVERR");
    reg_write(AMV_REG_CTRL, ENABLE | (32'h1 << AMV_CTRL_STOP_BIT));
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 1000, "idle after the stop");
    @(posedge clk);
    core_reset(8);
    dram.clear_errors();
    e2e_configure();
    dram.arm_error_id(AMV_RID_ANALYSIS, AMV_AXI_RESP_SLVERR, 1'b1, 1'b0, 1);
    e2e_push(2);
    e2e_wait_slot(2, SLOT_CYCLES, done);
    if (!done) return;
    expected_info = {25'd0, AMV_AXI_RESP_SLVERR, 1'b0, AMV_RID_ANALYSIS};
    reg_expect(AMV_REG_IRQ_STATUS, TRUNCATED | AXI_ERROR, SOLVE_FAIL | AXI_ERROR | TRUNCATED);
    reg_expect(AMV_REG_ERROR_INFO, expected_info, 32'h0000_FF7F);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'd1, ALL);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);

    // The truncated frame is not solved, and the next frame takes its bin set again
    $display("e2e_axi_error: frame 1 after the truncated frame");
    e2e_push(3);
    e2e_wait_slot(3, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    reg_expect(AMV_REG_CNT_SOLVE_CYCLES, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd2, ALL);
    e2e_expect_no_errors("after the frame behind the truncated one", ERRORS);
  endtask

  // One frame at twice the baseline. Two flushes follow it, so that slot 1 solves the frame
  // and slot 2 renders it without a second analysis.
  task automatic test_e2e_baseline2();
    bit done;
    e2e_setup();
    reg_expect(AMV_REG_VIEW_CFG, 32'h2000_0009, ALL);

    $display("e2e_baseline2: frame 0, analysis only");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    e2e_expect_no_errors("slot 0", ERRORS);

    $display("e2e_baseline2: flush, solving frame 0");
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID);

    $display("e2e_baseline2: flush, rendering frame 0 with views from -0.5 to 1.5");
    e2e_push(2);
    e2e_wait_render(2, done);
    if (!done) return;
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f0");
    reg_expect(AMV_REG_CNT_FRAMES_OUT, 32'd1, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd1, ALL);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0003_0100, 32'h00FF_FF07);
    e2e_expect_no_errors("after the output frame", ERRORS);
  endtask

  // The staging registers are cleared by the reset, so the first push is a flush, which
  // needs no addresses. A frame descriptor goes behind it once they are written again.
  task automatic test_core_reset_desc();
    logic slverr;
    longint reset_release;
    longint done_edge;
    bit started;
    int analysis_reads;

    dram.read_latency_min = 50;
    dram.read_latency_max = 400;
    dram.write_latency_min = 50;
    dram.write_latency_max = 400;
    preload_input(2);

    $display("core_reset_desc: descriptor push in the first cycle after a reset in mid-traffic");
    start_traffic("reset before the push", 1'b1);
    @(posedge clk);
    core_reset(8);
    reset_release = release_cycle;
    apb.write(AMV_REG_DESC_PUSH, 32'h1 << AMV_DESC_FLUSH_BIT, 4'hF, slverr);
    apb_done_edge(reset_release, done_edge);
    if (slverr !== 1'b0) fail("first push after the reset gave pslverr");
    if (done_edge != 5) begin
      fail($sformatf("first push after the reset ended at edge %0d, expected edge 5", done_edge));
    end

    // Check the flush is queued and nothing starts while disabled
    reg_expect(AMV_REG_DESC_STATUS, 32'h1, 32'h00FF_FF07);
    reg_expect(AMV_REG_DESC_IN_LO, 32'h0, ALL);
    reg_expect(AMV_REG_CTRL, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, 32'h1 << AMV_STATUS_BUSY_BIT);

    $display("core_reset_desc: drain, configure and queue a frame behind the flush");
    wait_axi_idle(20000, "after the reset");
    reg_poll(AMV_REG_STATUS, 32'h1, ALL, 5000, "STATUS idle after the drain");
    write_scratch();
    default_config();
    write_config();
    reg_write(AMV_REG_COMMIT, PENDING);
    stage_descriptor(1);
    reg_write(AMV_REG_DESC_PUSH, 32'h0);
    reg_expect(AMV_REG_DESC_STATUS, 32'h2, 32'h00FF_FF07);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);

    // The flush slot has nothing to solve or render, so the frame slot follows it at once
    $display("core_reset_desc: enable, the flush slot and then the frame slot start");
    analysis_reads = reads_by_id[AMV_RID_ANALYSIS];
    start_slots(started);
    if (!started) return;
    reg_poll(AMV_REG_DESC_STATUS, 32'h0002_0000, 32'h00FF_FF07, 2000,
             "both queued slots started");
    reg_expect(AMV_REG_STATUS, 32'h1 << AMV_STATUS_BUSY_BIT, 32'h1 << AMV_STATUS_BUSY_BIT);
    reg_poll(AMV_REG_IRQ_STATUS, FRAME_DONE, FRAME_DONE, 2000, "FRAME_DONE of the flush slot");
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd1, ALL);
    for (int waited = 0; waited < 20000 && reads_by_id[AMV_RID_ANALYSIS] == analysis_reads; waited += 100) begin
      idle_cycles(100);
    end
    if (reads_by_id[AMV_RID_ANALYSIS] == analysis_reads) fail("the frame slot read no input");
    else $display("core_reset_desc: the frame slot reads its input");
    e2e_expect_no_errors("after the slot starts", ERRORS);

    $display("core_reset_desc: stop and reset again");
    reg_write(AMV_REG_CTRL, ENABLE | (32'h1 << AMV_CTRL_STOP_BIT));
    @(posedge clk);
    core_reset(8);
    check_after_core_reset("second reset");
    dram.check_idle();
  endtask


  localparam logic [31:0] DEADLINE = 32'h1 << AMV_IRQ_DEADLINE_BIT;
  localparam longint DEADLINE_BUDGET_MAX = 20_000;

  // Write a later shadow set from its file, with a commit after the first commit_after registers
  task automatic e2e_write_set(input string name, input int commit_after);
    int fd;
    string line;
    logic [15:0] offset;
    logic [31:0] value;
    int written = 0;
    fd = e2e_open({name, ".txt"});
    if (fd == 0) return;
    while (e2e_line(fd, line)) begin
      if ($sscanf(line, "%h %h", offset, value) == 2) begin
        if (written == commit_after) reg_write(AMV_REG_COMMIT, PENDING);
        reg_write(offset, value);
        written++;
      end
    end
    $fclose(fd);
    if (written <= commit_after) reg_write(AMV_REG_COMMIT, PENDING);
    if (written == 0) fail($sformatf("%s.txt holds no register", name));
    $display("e2e: %0d registers of %s written, commit after %0d", written, name, commit_after);
  endtask

  // Poll until the slot count of DESC_STATUS reaches started
  task automatic e2e_wait_started(input int started);
    reg_poll(AMV_REG_DESC_STATUS, 32'(started) << 16, 32'h00FF_0000, 500,
             $sformatf("slot %0d started", started - 1));
  endtask

  // The running slot must not have finished yet, so that writes land inside it
  task automatic e2e_expect_running(input string what);
    logic [31:0] status;
    reg_read(AMV_REG_IRQ_STATUS, status);
    if (status & FRAME_DONE) fail($sformatf("%s: the slot had already finished", what));
    reg_expect(AMV_REG_STATUS, 32'h1 << AMV_STATUS_BUSY_BIT, 32'h1 << AMV_STATUS_BUSY_BIT);
  endtask

  // One frame on a grid of four rows (band 5), solved by the first flush and rendered by the second
  task automatic test_e2e_short_band();
    bit done;
    e2e_setup();
    reg_expect(AMV_REG_GRID_SIZE, 32'(meta("grid_rows")) << 16 | 32'(meta("grid_cols")), ALL);

    $display("e2e_short_band: frame 0 on a %0dx%0d grid, analysis only", e2e_cols, e2e_rows);
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    e2e_expect_no_errors("slot 0", ERRORS);

    $display("e2e_short_band: flush, solving frame 0 with band %0d", e2e_rows + 1);
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID);

    $display("e2e_short_band: flush, rendering frame 0");
    e2e_push(2);
    e2e_wait_render(2, done);
    if (!done) return;
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f0");
    reg_expect(AMV_REG_CNT_FRAMES_OUT, 32'd1, ALL);
    e2e_expect_no_errors("after the output frame", ERRORS);
  endtask

  // Refuse the slot of a frame whose set holds a margin above the largest, checking the model's code
  task automatic e2e_refused_slot(input int slot, input string what);
    reg_poll(AMV_REG_IRQ_STATUS, CONFIG_ERROR, CONFIG_ERROR, 500, what);
    reg_expect(AMV_REG_ERROR_INFO, 32'(meta("refused_code")) << 8, 32'h0000_FF00);
    $display("e2e_margin: %s refused with code %0d", what, meta("refused_code"));
  endtask

  // A margin of 24 rows refused, a frame at 23 solved and rendered in the slot of a second
  // frame refused for its margin
  task automatic test_e2e_margin();
    bit done;
    e2e_setup();
    reg_expect(AMV_REG_OUT_DELAY, 32'(meta("margin")) << 16 | 32'(meta("delay")), ALL);

    $display("e2e_margin: slot 0, a frame with a margin above the largest");
    e2e_write_set("set1", 1000);
    e2e_push(0);
    e2e_refused_slot(0, "slot 0");
    e2e_wait_started(1);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1 << AMV_STATUS_IDLE_BIT, 500, "idle after slot 0");
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd0, ALL);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);

    $display("e2e_margin: slot 1, frame 0 at the largest margin, analysis only");
    e2e_write_set("set2", 1000);
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd1, ALL);

    $display("e2e_margin: slot 2, flush, solving frame 0");
    e2e_push(2);
    e2e_wait_slot(2, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 2", ERRORS);

    $display("e2e_margin: slot 3, a frame refused for its margin, rendering frame 0");
    e2e_write_set("set1", 1000);
    e2e_push(3);
    e2e_refused_slot(3, "slot 3");
    e2e_wait_render(3, done);
    if (!done) return;
    e2e_wait_slot(3, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f0");
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd1, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_OUT, 32'd1, ALL);
    reg_expect(AMV_REG_DESC_STATUS, 32'h0004_0100, 32'h00FF_FF07);
    e2e_expect_no_errors("after the output frame", ERRORS & ~CONFIG_ERROR);
  endtask

  // The solve of frame 1 is aborted by WDOG_BUDGET. Frame 1 is rendered with the warp of
  // frame 0, and frame 2 is solved normally toward it.
  task automatic test_e2e_deadline();
    bit done;
    logic [31:0] solve_cycles;
    logic [31:0] budget;
    e2e_setup();
    reg_write(AMV_REG_IRQ_ENABLE, DEADLINE);

    $display("e2e_deadline: frames 0 and 1, and the solve of frame 0 without a budget");
    for (int slot = 0; slot < 2; slot++) begin
      e2e_push(slot);
      e2e_wait_slot(slot, SLOT_CYCLES, done);
      if (!done) return;
      e2e_check_bins($sformatf("f%0d", slot));
    end
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);
    budget = solve_cycles / 4 < DEADLINE_BUDGET_MAX ? solve_cycles / 4 : DEADLINE_BUDGET_MAX;
    if (budget == 0) begin
      fail("CNT_SOLVE_CYCLES is zero after the first solve");
      return;
    end

    $display("e2e_deadline: frame 2 with a budget of %0d cycles for the solve of frame 1 (the last took %0d)",
             budget, solve_cycles);
    reg_write(AMV_REG_WDOG_BUDGET, budget);
    e2e_push(2);
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    reg_expect(AMV_REG_IRQ_STATUS, DEADLINE, DEADLINE | SOLVE_FAIL | ANALYSIS_ERRORS);
    reg_expect(AMV_REG_CNT_DEADLINE, 32'd1, ALL);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_STATUS, WARP_VALID, WARP_VALID);
    check_irq(1'b1, "DEADLINE enabled");
    e2e_check_bins("f2");
    reg_write(AMV_REG_WDOG_BUDGET, 32'h0);
    reg_write(AMV_REG_IRQ_STATUS, DEADLINE);
    check_irq(1'b0, "DEADLINE cleared");
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);

    // The aborted warp slot is never complete, so the render of frame 1 uses slot 0
    $display("e2e_deadline: flush, solving frame 2 and rendering frame 1 with the warp of frame 0");
    e2e_push(3);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    e2e_check_warp("f2", 1'b0);
    e2e_wait_slot(3, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f1");
    reg_expect(AMV_REG_CNT_DEADLINE, 32'd1, ALL);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_OUT, 32'd2, ALL);
    e2e_expect_no_errors("after the output frame", ERRORS);
  endtask

  // A cut from one source to another at frame 1, then a smaller view size at frame 3
  task automatic test_e2e_scene_cut();
    bit done;
    e2e_setup();
    reg_write(AMV_REG_IRQ_ENABLE, SCENE_CUT_BIT);

    $display("e2e_scene_cut: frame 0 from the first source");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'h0, ALL);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, SCENE_CUT_BIT);

    $display("e2e_scene_cut: frame 1 from the second source, a cut");
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    e2e_check_warp("f0", 1'b0);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'd1, ALL);
    reg_expect(AMV_REG_IRQ_STATUS, SCENE_CUT_BIT, SCENE_CUT_BIT);
    check_irq(1'b1, "SCENE_CUT enabled");
    reg_write(AMV_REG_IRQ_STATUS, SCENE_CUT_BIT);
    check_irq(1'b0, "SCENE_CUT cleared");

    $display("e2e_scene_cut: frame 2, and the solve of frame 1 without the temporal term");
    e2e_push(2);
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f2");
    e2e_check_warp("f1", 1'b0);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'd1, ALL);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, SCENE_CUT_BIT);

    $display("e2e_scene_cut: frame 3 at a smaller view size, and the solve of frame 2 with the temporal term");
    e2e_write_set("set1", 1000);
    e2e_push(3);
    e2e_wait_slot(3, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f3");
    e2e_check_warp("f2", 1'b0);
    reg_expect(AMV_REG_CNT_SCENE_CUT, 32'd1, ALL);
    reg_expect(AMV_REG_IRQ_STATUS, 32'h0, SCENE_CUT_BIT);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd4, ALL);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    e2e_expect_no_errors("after frame 3", ERRORS);
  endtask

  // A solved frame, a frame truncated by a read error with a new view size committed during
  // it, and a frame at that size, solved toward the regular grid and rendered
  task automatic test_e2e_trunc_resize();
    bit done;
    logic [31:0] solve_cycles;
    e2e_setup();

    $display("e2e_trunc_resize: frame 0");
    e2e_push(0);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    e2e_expect_no_errors("slot 0", ERRORS);

    $display("e2e_trunc_resize: frame 1, whose first input read returns SLVERR, and the solve of frame 0");
    dram.arm_error_id(AMV_RID_ANALYSIS, AMV_AXI_RESP_SLVERR, 1'b1, 1'b0, 1);
    e2e_push(1);
    e2e_wait_started(2);
    e2e_write_set("set1", 1000);
    e2e_expect_running("new view size written in slot 1");
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    reg_expect(AMV_REG_IRQ_STATUS, TRUNCATED | AXI_ERROR, TRUNCATED | AXI_ERROR | SOLVE_FAIL);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'd1, ALL);
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    e2e_check_warp("f0", 1'b0);
    dram.clear_errors();
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);

    $display("e2e_trunc_resize: frame 2 at the new size, taking the commit");
    e2e_push(2);
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
    e2e_check_bins("f2");
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd3, ALL);
    e2e_expect_no_errors("slot 2", ERRORS);
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);

    $display("e2e_trunc_resize: flush, solving frame 2 toward the regular grid");
    e2e_push(3);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    e2e_check_warp("f2", 1'b0);
    e2e_wait_slot(3, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    e2e_expect_no_errors("slot 3", ERRORS);

    $display("e2e_trunc_resize: flush, rendering frame 2");
    e2e_push(4);
    e2e_wait_render(4, done);
    if (!done) return;
    e2e_wait_slot(4, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_output("f2");
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'd1, ALL);
    e2e_expect_no_errors("after the output frame", ERRORS);
  endtask

  // A set written and committed during frame 0 is taken by frame 1. A commit withdrawn by a
  // later shadow write during frame 1 leaves frame 2 with the set of frame 1.
  task automatic test_e2e_shadow();
    bit done;
    e2e_setup();

    $display("e2e_shadow: frame 0, and the second set written and committed while it runs");
    e2e_push(0);
    e2e_wait_started(1);
    e2e_write_set("set1", 1000);
    e2e_expect_running("second set written in slot 0");
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f0");
    reg_expect(AMV_REG_COMMIT, PENDING, PENDING);

    $display("e2e_shadow: frame 1 takes the commit, then a third set is committed and withdrawn");
    e2e_push(1);
    e2e_wait_started(2);
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
    e2e_write_set("set2", 1);
    e2e_expect_running("third set written in slot 1");
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    e2e_check_warp("f0", 1'b0);
    e2e_expect_no_errors("slot 1", ERRORS);

    $display("e2e_shadow: frame 2 with the set of frame 1");
    e2e_push(2);
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f2");
    e2e_check_warp("f1", 1'b0);
    reg_expect(AMV_REG_COMMIT, 32'h0, PENDING);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'h0, ALL);
    e2e_expect_no_errors("after frame 2", ERRORS);
  endtask

  // Power-on reset with AXI bursts in flight and slots running, then an APB write in the first
  // cycle after it and a restart whose reads and writes complete
  task automatic test_por_traffic();
    logic slverr;
    longint reset_release;
    longint done_edge;
    bit started;
    bit done;
    logic [31:0] status;
    int analysis_reads;
    int writes;

    if (!timeout_given) timeout_cycles = E2E_TIMEOUT;
    dram.read_latency_min = 50;
    dram.read_latency_max = 400;
    dram.write_latency_min = 50;
    dram.write_latency_max = 400;
    preload_input(2);

    $display("por_traffic: power-on reset in mid-traffic");
    start_traffic("power-on reset", 1'b1);
    @(posedge clk);
    #(EDGE_OFFSET);
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (8) begin
      @(posedge clk);
      if (axi_rready !== 1'b0 || axi_bready !== 1'b0) begin
        fail("rready or bready high during the power-on reset");
      end
    end
    #(EDGE_OFFSET);
    por_n = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    reset_release = release_cycle;
    apb.write(AMV_REG_WDOG_BUDGET, 32'h1234_5678, 4'hF, slverr);
    apb_done_edge(reset_release, done_edge);
    if (slverr !== 1'b0) fail("first write after the power-on reset gave pslverr");
    if (done_edge != 5) begin
      fail($sformatf("first write after the power-on reset ended at edge %0d, expected edge 5",
                     done_edge));
    end
    reg_expect(AMV_REG_WDOG_BUDGET, 32'h1234_5678, ALL);
    reg_write(AMV_REG_WDOG_BUDGET, 32'h0);
    if (dram.outstanding() != 0) fail("the DRAM model kept transactions over the power-on reset");
    reg_read(AMV_REG_IRQ_STATUS, status);
    $display("por_traffic: IRQ_STATUS %b after the reset", status);
    check_reset_values("after the power-on reset in mid-traffic");

    // The port guard is idle after the reset, so the scratch registers take writes at once
    $display("por_traffic: restart with one frame");
    analysis_reads = reads_by_id[AMV_RID_ANALYSIS];
    writes = dram.aw_count;
    prepare_slot(1);
    reg_write(AMV_REG_IRQ_STATUS, 32'h3FF);
    start_slots(started);
    if (!started) return;
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    if (reads_by_id[AMV_RID_ANALYSIS] == analysis_reads) fail("the restarted slot read no input");
    if (dram.aw_count == writes) fail("the restarted slot wrote nothing");
    $display("por_traffic: %0d input reads and %0d writes after the restart",
             reads_by_id[AMV_RID_ANALYSIS] - analysis_reads, dram.aw_count - writes);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd1, ALL);
    e2e_expect_no_errors("after the restart", ERRORS);

    $display("por_traffic: stop and drain");
    reg_write(AMV_REG_CTRL, 32'h1 << AMV_CTRL_STOP_BIT | ENABLE);
    reg_poll(AMV_REG_STATUS, 32'h1, 32'h1, 20000, "idle after the stop");
    wait_axi_idle(20000, "after the stop");
    dram.check_idle();
  endtask

  //----------------------------------------------------------------------------
  // Illegal AXI requests

  // The injection forces nets inside the core, which a netlist no longer has
`ifndef AMV_NETLIST
  `include "dv/tb/amv_illegal_axi.svh"

  localparam int ILLEGAL_READ_SKIP = 40;
  localparam int ILLEGAL_WRITE_SKIP = 2;

  // Frame 0 truncated by an unaligned input read, frame 1 in the same bin set, the solve of
  // frame 1 failed by a record write across a 4 KB page, and frame 2 solved without a temporal target
  task automatic test_illegal_axi();
    bit done;
    logic [31:0] solve_cycles;
    e2e_setup();
    reg_write(AMV_REG_IRQ_ENABLE, AXI_ILLEGAL);

    $display("illegal_axi: frame 0, input read %0d forced to an unaligned address", ILLEGAL_READ_SKIP);
    arm_injection(1'b0, AMV_RID_ANALYSIS, ILLEGAL_READ_SKIP, CHECK_ALIGN);
    e2e_push(0);
    wait_illegal_answer(1'b0, SLOT_CYCLES);
    check_irq(1'b1, "AXI_ILLEGAL enabled, after the read");
    e2e_wait_slot(0, SLOT_CYCLES, done);
    if (!done) return;
    check_illegal_report(1'b0);
    reg_expect(AMV_REG_IRQ_STATUS, TRUNCATED | AXI_ILLEGAL, TRUNCATED | AXI_ILLEGAL | AXI_ERROR | SOLVE_FAIL);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'd1, ALL);
    reg_write(AMV_REG_IRQ_STATUS, TRUNCATED | AXI_ILLEGAL);
    check_irq(1'b0, "AXI_ILLEGAL cleared");

    $display("illegal_axi: frame 1 after the truncated frame");
    e2e_push(1);
    e2e_wait_slot(1, SLOT_CYCLES, done);
    if (!done) return;
    e2e_check_bins("f1");
    reg_expect(AMV_REG_CNT_SOLVE_CYCLES, 32'h0, ALL);
    reg_expect(AMV_REG_CNT_FRAMES_IN, 32'd2, ALL);
    e2e_expect_no_errors("slot 1", ERRORS | AXI_ILLEGAL);

    $display("illegal_axi: frame 2, and the solve of frame 1 with record write %0d of engine 0 forced across a 4 KB page",
             ILLEGAL_WRITE_SKIP);
    arm_injection(1'b1, AMV_WID_SOLVER0, ILLEGAL_WRITE_SKIP, CHECK_PAGE);
    e2e_push(2);
    wait_illegal_answer(1'b1, SLOT_CYCLES);
    check_irq(1'b1, "AXI_ILLEGAL enabled, after the write");
    e2e_wait_slot(2, RENDER_SLOT_CYCLES, done);
    if (!done) return;
    check_illegal_report(1'b1);
    reg_expect(AMV_REG_IRQ_STATUS, SOLVE_FAIL | AXI_ILLEGAL, TRUNCATED | AXI_ILLEGAL | AXI_ERROR | SOLVE_FAIL);
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'd1, ALL);
    reg_expect(AMV_REG_STATUS, 32'h0, WARP_VALID);
    e2e_check_bins("f2");
    reg_write(AMV_REG_IRQ_STATUS, SOLVE_FAIL | AXI_ILLEGAL);
    check_irq(1'b0, "AXI_ILLEGAL cleared");
    reg_read(AMV_REG_CNT_SOLVE_CYCLES, solve_cycles);

    $display("illegal_axi: flush, solving frame 2 with no complete warp before it");
    e2e_push(3);
    e2e_wait_solve(solve_cycles, SLOT_CYCLES, solve_cycles);
    e2e_check_warp("f2", 1'b0);
    reg_poll(AMV_REG_STATUS, WARP_VALID, WARP_VALID, 50, "WARP_VALID after the solve of frame 2");
    reg_expect(AMV_REG_CNT_SOLVE_FAIL, 32'd1, ALL);
    reg_expect(AMV_REG_CNT_TRUNCATED, 32'd1, ALL);
    e2e_expect_no_errors("after the solve of frame 2", ERRORS | AXI_ILLEGAL);
    for (int c = 0; c < AMV_RD_CLIENTS; c++) begin
      $display("illegal_axi: client %0d took %0d reads and %0d writes", c, requests_by_client[0][c],
               requests_by_client[1][c]);
    end
  endtask
`endif

  //----------------------------------------------------------------------------
  // Run

  initial begin
    longint value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/tb";
    if ($value$plusargs("timeout=%d", value)) begin
      timeout_cycles = value;
      timeout_given = 1'b1;
    end
    if ($test$plusargs("apb_verbose")) apb.verbose = 1'b1;
    if ($test$plusargs("dram_verbose")) dram.verbose = 1'b1;
    dram.check_w_after_aw = 1'b1;
    $display("tb_m2m: test %s, build folder %s, watchdog %0d cycles", test_name, build_dir,
             timeout_cycles);
    build_register_map();

    power_on_reset(8);

    case (test_name)
      "reg_reset": test_reg_reset();
      "reg_rw": test_reg_rw();
      "prog_window": test_prog_window();
      "scratch_lock": test_scratch_lock();
      "irq": test_irq();
      "config_error": test_config_error();
      "commit": test_commit();
      "desc_queue": test_desc_queue();
      "core_reset": test_core_reset();
      "core_reset_desc": test_core_reset_desc();
      "por": test_por();
      "e2e_bins": test_e2e_bins();
      "e2e_warp": test_e2e_warp();
      "e2e_nomatch": test_e2e_nomatch();
      "e2e_frames": test_e2e_frames();
      "e2e_axi_error": test_e2e_axi_error();
      "e2e_baseline2": test_e2e_baseline2();
      "e2e_short_band": test_e2e_short_band();
      "e2e_deadline": test_e2e_deadline();
      "e2e_scene_cut": test_e2e_scene_cut();
      "e2e_trunc_resize": test_e2e_trunc_resize();
      "e2e_shadow": test_e2e_shadow();
      "e2e_margin": test_e2e_margin();
      "por_traffic": test_por_traffic();
`ifndef AMV_NETLIST
      "illegal_axi": test_illegal_axi();
`else
      "illegal_axi": $fatal(1, "tb: illegal_axi forces nets inside the core and has no netlist run");
`endif
      default: $fatal(1, "tb: unknown test %s", test_name);
    endcase

    // Summary
    repeat (10) @(posedge clk);
    dram.report();
    errors += apb.error_count + dram.error_count;
    $display("tb_m2m: %s ran %0d APB accesses in %0d cycles, %0d errors", test_name,
             apb.access_count, cycle, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %s", test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
