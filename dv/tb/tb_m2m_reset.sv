// Reset from unknown state

`timescale 1ns / 1ps

module tb_m2m_reset;

  `include "amv_regs.vh"

  localparam realtime CLOCK_HALF = 0.8335;
  localparam realtime EDGE_OFFSET = 0.4;
  localparam realtime SETTLE = 0.2;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int APB_WAIT_LIMIT = 16;

  // Register values that the specification gives
  localparam logic [31:0] ID_VALUE = 32'h414D_5601;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0001;
  localparam logic [15:0] UNMAPPED_ADDR = 16'h0030;

  logic clk = 1'b0;
  logic clock_on = 1'b0;
  logic rst_n = 1'b1;
  logic por_n = 1'b1;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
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
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_rready;

  // Subordinate side of the AXI port held idle
  logic axi_awready = 1'b0;
  logic axi_wready = 1'b0;
  logic [3:0] axi_bid = '0;
  logic [1:0] axi_bresp = '0;
  logic axi_bvalid = 1'b0;
  logic axi_arready = 1'b0;
  logic [3:0] axi_rid = '0;
  logic [255:0] axi_rdata = '0;
  logic [1:0] axi_rresp = '0;
  logic axi_rlast = 1'b0;
  logic axi_rvalid = 1'b0;

  int errors = 0;
  int checked_cycles = 0;
  int access_count = 0;
  bit in_reset = 1'b0;
  bit after_reset = 1'b0;

  always #(CLOCK_HALF) if (clock_on) clk = ~clk;

  amv_m2m_top dut (
      `include "dv/tb/amv_top_connections.svh"
  );

  function automatic void fail(input string text);
    $error("tb: %s", text);
    errors++;
  endfunction

  // Report a control output that is X or Z
  function automatic void expect_known(input string name, input logic value, input string when);
    if ($isunknown(value)) fail($sformatf("%s is %b %s", name, value, when));
  endfunction

  function automatic void expect_level(input string name, input logic value, input logic level,
                                       input string when);
    if (value !== level) fail($sformatf("%s is %b %s, expected %b", name, value, when, level));
  endfunction

  // Check every control output for X and Z, and the levels the specification gives
  task automatic check_outputs(input string when);
    expect_known("apb_pready", apb_pready, when);
    expect_known("apb_pslverr", apb_pslverr, when);
    expect_known("irq", irq, when);
    expect_known("axi_awvalid", axi_awvalid, when);
    expect_known("axi_wvalid", axi_wvalid, when);
    expect_known("axi_wlast", axi_wlast, when);
    expect_known("axi_bready", axi_bready, when);
    expect_known("axi_arvalid", axi_arvalid, when);
    expect_known("axi_rready", axi_rready, when);
    if ($isunknown({axi_awcache, axi_awprot, axi_arcache, axi_arprot})) begin
      fail($sformatf("a fixed AXI attribute is unknown %s", when));
    end

    // Unconfigured, the block makes no AXI request and raises no interrupt
    expect_level("axi_awvalid", axi_awvalid, 1'b0, when);
    expect_level("axi_wvalid", axi_wvalid, 1'b0, when);
    expect_level("axi_arvalid", axi_arvalid, 1'b0, when);
    expect_level("irq", irq, 1'b0, when);

    // The port guard holds both response readies low in the power-on reset
    if (in_reset) begin
      expect_level("axi_bready", axi_bready, 1'b0, when);
      expect_level("axi_rready", axi_rready, 1'b0, when);
      expect_level("apb_pready", apb_pready, 1'b0, when);
    end
    checked_cycles++;
  endtask

  // Check at every falling edge while the reset is asserted and after it
  always @(negedge clk) begin
    if (in_reset) check_outputs("in reset");
    else if (after_reset) check_outputs("after reset");
  end

  // One APB access, checked cycle by cycle against the one wait state of the access phase
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    int waits;
    @(posedge clk);
    #(EDGE_OFFSET);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? wdata : '0;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    if (apb_pready !== 1'b0) fail($sformatf("apb_pready is %b in a setup phase", apb_pready));

    #(EDGE_OFFSET);
    apb_penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_pready === 1'b1) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) begin
        fail($sformatf("no apb_pready within %0d cycles at 0x%03h", APB_WAIT_LIMIT, addr));
        break;
      end
    end
    if (waits != 1) begin
      fail($sformatf("access to 0x%03h took %0d wait states, expected 1", addr, waits));
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    access_count++;
    if (!write && $isunknown(rdata)) fail($sformatf("apb_prdata is %h at 0x%03h", rdata, addr));

    #(EDGE_OFFSET);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] value,
                             input logic [31:0] mask, input logic error, input string name);
    logic [31:0] data;
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    $display("tb_m2m_reset: read %s at 0x%03h: 0x%08h, pslverr %b", name, addr, data, slverr);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, data & mask, value & mask));
    end
    if (slverr !== error) fail($sformatf("%s gives pslverr %b, expected %b", name, slverr, error));
  endtask

  initial begin
    logic [31:0] data;
    logic slverr;
    int first_done;

    // Power up with the clock stopped and every register unknown
    $display("tb_m2m_reset: power-up, clock stopped");
    #(4 * CLOCK_HALF);

    // Assert both resets with no clock edge, so only their asynchronous action counts
    por_n = 1'b0;
    rst_n = 1'b0;
    #(SETTLE);
    in_reset = 1'b1;
    check_outputs("after the reset is asserted, before any clock edge");
    $display("tb_m2m_reset: resets asserted, outputs checked before the first clock edge");

    // Run the clock in reset
    clock_on = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    $display("tb_m2m_reset: %0d clock edges in reset", RESET_CYCLES);

    // Release both resets together, as at power-up
    #(EDGE_OFFSET);
    por_n = 1'b1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    after_reset = 1'b1;
    $display("tb_m2m_reset: resets released");

    // Idle for a while, then the registers that the specification fixes
    repeat (RUN_CYCLES / 2) @(posedge clk);
    first_done = checked_cycles;
    read_expect(AMV_REG_ID, ID_VALUE, 32'hFFFF_FFFF, 1'b0, "ID");
    read_expect(AMV_REG_BUILD, 32'h0, 32'h1, 1'b0, "BUILD");
    read_expect(AMV_REG_STATUS, STATUS_RESET, 32'hFFFF_FFFF, 1'b0, "STATUS");
    read_expect(UNMAPPED_ADDR, 32'h0, 32'hFFFF_FFFF, 1'b1, "an unmapped address");
    apb_access(1'b1, AMV_REG_ID, 32'h0, data, slverr);
    if (slverr !== 1'b1) fail($sformatf("a write to ID gives pslverr %b, expected 1", slverr));
    read_expect(AMV_REG_ID, ID_VALUE, 32'hFFFF_FFFF, 1'b0, "ID after the refused write");
    apb_access(1'b1, AMV_REG_IRQ_ENABLE, 32'hFFFF_FFFF, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("a write to IRQ_ENABLE gives pslverr %b", slverr));
    $display("tb_m2m_reset: %0d APB accesses checked", access_count);

    // Run on with every interrupt enabled and nothing pending
    while (checked_cycles < first_done + RUN_CYCLES / 2) @(posedge clk);
    @(negedge clk);
    after_reset = 1'b0;

    $display("tb_m2m_reset: %0d cycles checked in and after reset, %0d errors", checked_cycles,
             errors);
    if (checked_cycles < RESET_CYCLES + RUN_CYCLES) fail("fewer cycles checked than planned");
    if (errors != 0) $fatal(1, "TEST FAILED: reset_x");
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #((2 * RESET_CYCLES + 2 * RUN_CYCLES + 400) * 2 * CLOCK_HALF);
    $fatal(1, "tb: watchdog expired in test reset_x");
  end

endmodule
