// Both shipped builds in one model

`timescale 1ns / 1ps

module amv_builds_bench #(
    parameter int INLINE = 0
) (
    output bit done,
    output int errors
);

  localparam int CORE_HALF_PERIOD_PS = 834;
  localparam int PANEL_HALF_PERIOD_PS = 842;
  localparam string NAME = INLINE ? "inline" : "m2m";

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         por_n = 1'b1;
  logic         apb_psel = 1'b0;
  logic         apb_penable = 1'b0;
  logic         apb_pwrite = 1'b0;
  logic [ 15:0] apb_paddr = '0;
  logic [ 31:0] apb_pwdata = '0;
  logic [  3:0] apb_pstrb = 4'hf;
  logic [  2:0] apb_pprot = 3'b000;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         irq;

  // AXI port, ready and answering nothing
  logic [  3:0] axi_awid;
  logic [ 39:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic         axi_awvalid;
  logic         axi_awready = 1'b1;
  logic [255:0] axi_wdata;
  logic [ 31:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_wready = 1'b1;
  logic [  3:0] axi_bid = '0;
  logic [  1:0] axi_bresp = '0;
  logic         axi_bvalid = 1'b0;
  logic         axi_bready;
  logic [  3:0] axi_arid;
  logic [ 39:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic         axi_arvalid;
  logic         axi_arready = 1'b1;
  logic [  3:0] axi_rid = '0;
  logic [255:0] axi_rdata = '0;
  logic [  1:0] axi_rresp = '0;
  logic         axi_rlast = 1'b0;
  logic         axi_rvalid = 1'b0;
  logic         axi_rready;

  // Video ports of the inline build, idle
  logic [ 29:0] vin_tdata = '0;
  logic         vin_tuser = 1'b0;
  logic         vin_tlast = 1'b0;
  logic         vin_tvalid = 1'b0;
  logic         vin_tready;
  logic         panel_clk = 1'b0;
  logic         panel_rst_n = 1'b1;
  logic [ 29:0] vout_tdata;
  logic         vout_tuser;
  logic         vout_tlast;
  logic         vout_tvalid;
  logic         vout_tready = 1'b1;

  always #(CORE_HALF_PERIOD_PS * 1ps) clk = ~clk;
  always #(PANEL_HALF_PERIOD_PS * 1ps) panel_clk = ~panel_clk;

  if (INLINE != 0) begin : g_inline
    amv_inline_top u_top (.*);
  end else begin : g_m2m
    amv_m2m_top u_top (.*);
  end

  // No AXI request and no video leaves an unconfigured block
  always @(posedge clk) begin
    if (por_n && (axi_arvalid === 1'b1 || axi_awvalid === 1'b1 || axi_wvalid === 1'b1)) begin
      errors++;
      $display("%s: AXI request from an unconfigured block", NAME);
    end
    if (INLINE != 0 && panel_rst_n && vout_tvalid === 1'b1) begin
      errors++;
      $display("%s: output pixel from an unconfigured block", NAME);
    end
  end

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr);
    @(posedge clk);
    apb_psel   <= 1'b1;
    apb_pwrite <= write;
    apb_paddr  <= addr;
    apb_pwdata <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want,
                             input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] value;
    logic        slverr;
    access(1'b0, addr, '0, value, slverr);
    if (slverr !== 1'b0 || (value & mask) !== (want & mask)) begin
      errors++;
      $display("%s: register %h reads %h, error %b, expected %h under mask %h", NAME, addr, value,
               slverr, want, mask);
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] value;
    logic        slverr;
    access(1'b1, addr, data, value, slverr);
    if (slverr !== 1'b0) begin
      errors++;
      $display("%s: write to %h answered with an error", NAME, addr);
    end
  endtask

  // Reset values of the register table
  task automatic check_reset_values();
    expect_read(16'h000, 32'h414D_5601);
    expect_read(16'h004, 32'(INLINE), 32'h1);
    expect_read(16'h008, 32'h0);
    expect_read(16'h00C, 32'h0);
    expect_read(16'h010, 32'h1);
    expect_read(16'h014, 32'h0);
    expect_read(16'h018, 32'h0);
    expect_read(16'h01C, 32'h0);
    expect_read(16'h020, 32'h0);
    expect_read(16'h024, 32'h0);
    expect_read(16'h028, 32'h0);
    for (int addr = 16'h040; addr <= 16'h054; addr += 4) expect_read(16'(addr), 32'h0);
    expect_read(16'h05C, 32'h0);
    for (int addr = 16'h100; addr <= 16'h178; addr += 4) begin
      expect_read(16'(addr), (addr >= 16'h124 && addr <= 16'h134) ? 32'h4000_0000 : 32'h0);
    end
    for (int addr = 16'h200; addr <= 16'h228; addr += 4) expect_read(16'(addr), 32'h0);
    if (irq !== 1'b0) begin
      errors++;
      $display("%s: interrupt raised after reset", NAME);
    end
  endtask

  initial begin
    // Assert the resets by an edge, so that flops with an asynchronous reset start in reset
    // whatever start value the simulator gives them
    por_n = 1'b0;
    rst_n = 1'b0;
    panel_rst_n = 1'b0;
    $display("%s: reset values", NAME);
    #10ns;
    por_n = 1'b1;
    rst_n = 1'b1;
    panel_rst_n = 1'b1;
    repeat (8) @(posedge clk);
    check_reset_values();

    // Read back written values, then take them away with a core reset alone
    $display("%s: register writes and a core reset", NAME);
    write(16'h018, 32'h0000_07ff);
    write(16'h020, 32'h1234_5000);
    write(16'h124, 32'h1234_5678);
    expect_read(16'h018, 32'h0000_07ff, 32'h0000_07ff);
    expect_read(16'h020, 32'h1234_5000, 32'hffff_f000);
    expect_read(16'h124, 32'h1234_5678);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    check_reset_values();
    done = 1'b1;
  end

endmodule

module amv_builds;

  bit done_m2m;
  bit done_inline;
  int errors_m2m;
  int errors_inline;

  amv_builds_bench #(.INLINE(0)) u_m2m (
      .done  (done_m2m),
      .errors(errors_m2m)
  );

  amv_builds_bench #(.INLINE(1)) u_inline (
      .done  (done_inline),
      .errors(errors_inline)
  );

  initial begin
    fork
      wait (done_m2m && done_inline);
      begin
        #100us;
        $fatal(1, "builds: watchdog");
      end
    join_any
    if (errors_m2m + errors_inline != 0) $fatal(1, "builds: %0d mismatches", errors_m2m + errors_inline);
    $display("TEST PASSED");
    $finish;
  end

endmodule
