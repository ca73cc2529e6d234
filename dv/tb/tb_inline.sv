// Inline top-level testbench

`timescale 1ns / 1ps

module tb_inline;

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_fp.vh"

  localparam realtime CLOCK_HALF = 0.8335;
  localparam realtime PANEL_HALF = 0.842;
  localparam realtime EDGE_OFFSET = 0.4;
  localparam logic [31:0] ALL = 32'hFFFF_FFFF;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
  } register_t;

  // Clocks, resets and DUT ports
  logic clk = 1'b0;
  logic panel_clk = 1'b0;
  logic rst_n = 1'b1;
  logic por_n = 1'b1;
  logic panel_rst_n = 1'b1;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic [3:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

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
  int errors = 0;
  int vin_taken = 0;
  register_t registers[$];

  // Reset bookkeeping for the monitors
  longint release_cycle = -100;
  longint panel_release_cycle = -100;
  longint apb_done_cycle = -1;

  always #(CLOCK_HALF) clk = ~clk;
  always #(PANEL_HALF) panel_clk = ~panel_clk;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge panel_clk) panel_cycle <= panel_cycle + 1;

  amv_inline_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .por_n(por_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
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
      .vout_tready(vout_tready)
  );

  amv_apb_master apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  // The DRAM port is reset by por_n only, as the AXI port guard is
  amv_axi_dram dram (
      .clk(clk),
      .rst_n(por_n),
      .awid(axi_awid),
      .awaddr(axi_awaddr),
      .awlen(axi_awlen),
      .awsize(axi_awsize),
      .awburst(axi_awburst),
      .awcache(axi_awcache),
      .awprot(axi_awprot),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata(axi_wdata),
      .wstrb(axi_wstrb),
      .wlast(axi_wlast),
      .wvalid(axi_wvalid),
      .wready(axi_wready),
      .bid(axi_bid),
      .bresp(axi_bresp),
      .bvalid(axi_bvalid),
      .bready(axi_bready),
      .arid(axi_arid),
      .araddr(axi_araddr),
      .arlen(axi_arlen),
      .arsize(axi_arsize),
      .arburst(axi_arburst),
      .arcache(axi_arcache),
      .arprot(axi_arprot),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid(axi_rid),
      .rdata(axi_rdata),
      .rresp(axi_rresp),
      .rlast(axi_rlast),
      .rvalid(axi_rvalid),
      .rready(axi_rready)
  );

  amv_axis_source #(
      .NAME("vin")
  ) source (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(vin_tdata),
      .tuser(vin_tuser),
      .tlast(vin_tlast),
      .tvalid(vin_tvalid),
      .tready(vin_tready)
  );

  // The render path is not in the core yet, so the panel must stay silent
  amv_axis_sink #(
      .NAME("vout")
  ) sink (
      .clk(panel_clk),
      .rst_n(panel_rst_n),
      .tdata(vout_tdata),
      .tuser(vout_tuser),
      .tlast(vout_tlast),
      .tvalid(vout_tvalid),
      .tready(vout_tready)
  );

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $fatal(1, "tb: watchdog expired after %0d cycles in test %s", cycle, test_name);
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
    if (por_n === 1'b1 && (rst_n === 1'b0 || cycle - release_cycle <= 1)) begin
      if (apb_pready !== 1'b0)
        fail($sformatf("apb_pready is %b inside the core reset", apb_pready));
      if (vin_tready !== 1'b0)
        fail($sformatf("vin_tready is %b inside the core reset", vin_tready));
    end
  end

  always @(posedge panel_clk) begin
    if (vout_tvalid !== 1'b0 && (panel_rst_n === 1'b0 || panel_cycle - panel_release_cycle <= 1)) begin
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
        repeat (2) @(posedge clk);
        #(EDGE_OFFSET / 2);
        if (!(apb_psel && apb_penable)) fail("APB read not in its access phase at the reset");
        core_reset(12);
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
  // Run

  initial begin
    longint value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/tb";
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    $display("tb_inline: test %s, build folder %s, watchdog %0d cycles", test_name, build_dir,
             timeout_cycles);
    build_register_map();
    source.valid_percent = 100;
    sink.ready_percent   = 100;

    // Start the reset synchronizers high and then assert every reset, so that each synchronized
    // reset falls with an edge. A simulator that starts its flops at zero would otherwise never
    // reset the flops behind them before the first clock edge.
    force dut.u_core.u_core_reset.u_sync.sync = 1'b1;
    force dut.u_core.u_guard_reset.u_sync.sync = 1'b1;
    force dut.u_panel_reset.u_sync.sync = 1'b1;
    force dut.u_panel_out.u_panel_reset_core.u_sync.sync = 1'b1;
    force dut.u_panel_out.u_core_reset_panel.u_sync.sync = 1'b1;
    #0.05;
    release dut.u_core.u_core_reset.u_sync.sync;
    release dut.u_core.u_guard_reset.u_sync.sync;
    release dut.u_panel_reset.u_sync.sync;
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
      default: $fatal(1, "tb: unknown test %s", test_name);
    endcase

    // Summary
    repeat (20) @(posedge clk);
    dram.check_idle();
    errors += apb.error_count + dram.error_count + sink.error_count;
    if (sink.pixels_received != 0)
      fail($sformatf("%0d panel pixels without a render", sink.pixels_received));
    $display("tb_inline: %s ran %0d APB accesses and %0d input pixels in %0d cycles, %0d errors",
             test_name, apb.access_count, vin_taken, cycle, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %s", test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
