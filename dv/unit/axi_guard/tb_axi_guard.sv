// AXI port guard unit test

`timescale 1ns / 1ps

module tb_axi_guard;

  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int LEN_W = 8;
  localparam int ID_W = 4;
  localparam int IDS = 7;
  localparam int WATCHDOG_CYCLES = 300000;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [ID_W-1:0]   id;
    int                due;
  } burst_t;

  logic                clk = 1'b0;
  logic                por_n = 1'b1;
  logic                rst_n = 1'b1;
  logic                core_rst_n;

  logic                core_arvalid;
  logic                core_arready;
  logic   [  ID_W-1:0] core_arid;
  logic   [ADDR_W-1:0] core_araddr;
  logic   [ LEN_W-1:0] core_arlen;
  logic                core_rvalid;
  logic                core_rready;
  logic   [  ID_W-1:0] core_rid;
  logic   [DATA_W-1:0] core_rdata;
  logic   [       1:0] core_rresp;
  logic                core_rlast;
  logic                core_awvalid;
  logic                core_awready;
  logic   [  ID_W-1:0] core_awid;
  logic   [ADDR_W-1:0] core_awaddr;
  logic   [ LEN_W-1:0] core_awlen;
  logic                core_wvalid;
  logic                core_wready;
  logic   [DATA_W-1:0] core_wdata;
  logic   [STRB_W-1:0] core_wstrb;
  logic                core_bvalid;
  logic                core_bready;
  logic   [  ID_W-1:0] core_bid;
  logic   [       1:0] core_bresp;

  logic                m_axi_arvalid;
  logic                m_axi_arready;
  logic   [  ID_W-1:0] m_axi_arid;
  logic   [ADDR_W-1:0] m_axi_araddr;
  logic   [ LEN_W-1:0] m_axi_arlen;
  logic   [       2:0] m_axi_arsize;
  logic   [       1:0] m_axi_arburst;
  logic                m_axi_rvalid;
  logic                m_axi_rready;
  logic   [  ID_W-1:0] m_axi_rid;
  logic   [DATA_W-1:0] m_axi_rdata;
  logic   [       1:0] m_axi_rresp;
  logic                m_axi_rlast;
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic   [  ID_W-1:0] m_axi_awid;
  logic   [ADDR_W-1:0] m_axi_awaddr;
  logic   [ LEN_W-1:0] m_axi_awlen;
  logic   [       2:0] m_axi_awsize;
  logic   [       1:0] m_axi_awburst;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic   [DATA_W-1:0] m_axi_wdata;
  logic   [STRB_W-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic   [  ID_W-1:0] m_axi_bid;
  logic   [       1:0] m_axi_bresp;
  logic                axi_idle;

  int                  read_pct = 0;
  int                  write_pct = 0;
  int                  rready_pct = 100;
  int                  bready_pct = 100;
  logic   [       7:0] epoch = 8'd1;
  int                  cycle = 0;
  int                  errors = 0;
  int                  reads_done = 0;
  int                  writes_done = 0;
  int                  filler_beats = 0;
  int                  data_beats = 0;
  int                  dropped_reads = 0;
  int                  dropped_writes = 0;

  burst_t              core_reads           [IDS] [$];
  int                  core_read_beat       [IDS];
  int                  core_writes          [IDS];
  burst_t              core_wqueue          [  $];
  int                  core_wbeat;


  always #0.8335 clk = ~clk;

  amv_axi_guard u_dut (
      .clk          (clk),
      .por_n        (por_n),
      .rst_n        (rst_n),
      .core_rst_n   (core_rst_n),
      .core_arvalid (core_arvalid),
      .core_arready (core_arready),
      .core_arid    (core_arid),
      .core_araddr  (core_araddr),
      .core_arlen   (core_arlen),
      .core_rvalid  (core_rvalid),
      .core_rready  (core_rready),
      .core_rid     (core_rid),
      .core_rdata   (core_rdata),
      .core_rresp   (core_rresp),
      .core_rlast   (core_rlast),
      .core_awvalid (core_awvalid),
      .core_awready (core_awready),
      .core_awid    (core_awid),
      .core_awaddr  (core_awaddr),
      .core_awlen   (core_awlen),
      .core_wvalid  (core_wvalid),
      .core_wready  (core_wready),
      .core_wdata   (core_wdata),
      .core_wstrb   (core_wstrb),
      .core_bvalid  (core_bvalid),
      .core_bready  (core_bready),
      .core_bid     (core_bid),
      .core_bresp   (core_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .axi_idle     (axi_idle)
  );

  // Memory contents follow from the address, which carries the reset epoch
  function automatic logic [DATA_W-1:0] beat_data(logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = addr[36:5] * 32'hc2b2_ae35 + w;
    return data;
  endfunction

  function automatic burst_t random_burst(int id);
    burst_t burst;
    int     len;
    len = $urandom_range(15);
    burst.len = LEN_W'(len);
    burst.id = ID_W'(id);
    burst.addr = {4'd0, epoch, 4'(id), 12'($urandom), 7'($urandom_range(127 - len)), 5'd0};
    burst.due = 0;
    return burst;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Core master: requests held until taken, data right behind its address
  always @(posedge clk or negedge core_rst_n) begin
    burst_t burst;
    if (!core_rst_n) begin
      core_arvalid <= 1'b0;
      core_awvalid <= 1'b0;
      core_wvalid  <= 1'b0;
      core_rready  <= 1'b0;
      core_bready  <= 1'b0;
      core_wqueue.delete();
      core_wbeat = 0;
      for (int id = 0; id < IDS; id++) begin
        core_reads[id].delete();
        core_read_beat[id] = 0;
        core_writes[id] = 0;
      end
    end else begin
      if (core_arvalid && core_arready) begin
        core_reads[core_arid].push_back('{addr: core_araddr, len: core_arlen, id: core_arid,
                                        due: 0});
      end
      if (!core_arvalid || core_arready) begin
        if ($urandom_range(99) < read_pct) begin
          burst = random_burst($urandom_range(IDS - 1));
          core_arvalid <= 1'b1;
          core_arid <= burst.id;
          core_araddr <= burst.addr;
          core_arlen <= burst.len;
        end else begin
          core_arvalid <= 1'b0;
        end
      end

      if (core_awvalid && core_awready) core_writes[core_awid]++;
      if (!core_awvalid || core_awready) begin
        if ($urandom_range(99) < write_pct && core_wqueue.size() < 6) begin
          burst = random_burst($urandom_range(IDS - 1));
          core_awvalid <= 1'b1;
          core_awid <= burst.id;
          core_awaddr <= burst.addr;
          core_awlen <= burst.len;
          core_wqueue.push_back(burst);
        end else begin
          core_awvalid <= 1'b0;
        end
      end

      if (core_wvalid && core_wready) begin
        if (core_wbeat == int'(core_wqueue[0].len)) begin
          void'(core_wqueue.pop_front());
          core_wbeat = 0;
        end else begin
          core_wbeat++;
        end
      end
      if (!core_wvalid || core_wready) begin
        if (core_wqueue.size() > 0) begin
          core_wvalid <= 1'b1;
          core_wdata  <= beat_data(core_wqueue[0].addr + ADDR_W'(core_wbeat * 32));
          core_wstrb  <= ~STRB_W'(core_wbeat);
        end else begin
          core_wvalid <= 1'b0;
        end
      end

      core_rready <= ($urandom_range(99) < rready_pct);
      core_bready <= ($urandom_range(99) < bready_pct);
    end
  end

  // Core side check: every response belongs to a request of this reset epoch
  always @(posedge clk) begin
    logic [ADDR_W-1:0] addr;
    if (core_rst_n && core_rvalid && core_rready) begin
      if (core_rid >= IDS || core_reads[core_rid].size() == 0) begin
        errors++;
        $display("core: read data for ID %0d with nothing outstanding", core_rid);
      end else begin
        addr = core_reads[core_rid][0].addr + ADDR_W'(core_read_beat[core_rid] * 32);
        if (core_rdata !== beat_data(
                addr
            ) || core_rlast !==
                (core_read_beat[core_rid] == int'(core_reads[core_rid][0].len))) begin
          errors++;
          $display("core: stale or wrong read beat for %h", addr);
        end
        if (core_rlast) begin
          void'(core_reads[core_rid].pop_front());
          core_read_beat[core_rid] = 0;
          reads_done++;
        end else begin
          core_read_beat[core_rid]++;
        end
      end
    end
    if (core_rst_n && core_bvalid && core_bready) begin
      if (core_bid >= IDS || core_writes[core_bid] == 0) begin
        errors++;
        $display("core: write response for ID %0d with nothing outstanding", core_bid);
      end else begin
        core_writes[core_bid]--;
        writes_done++;
      end
    end
  end

  // Check one data beat at the DRAM: its data and its strobes from its place in the burst
  function automatic void check_beat(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                                     logic [STRB_W-1:0] strb, int beat);
    if (strb == '0) begin
      filler_beats++;
    end else begin
      data_beats++;
      if (data !== beat_data(addr) || strb !== ~STRB_W'(beat)) begin
        errors++;
        $display("memory: write beat %0d at %h wrong", beat, addr);
      end
    end
  endfunction

  // Read data of the DRAM follows from the address, and every write beat is checked
  class address_content extends amv_dram_pkg::amv_dram_content;
    virtual function logic [255:0] fill(input longint unsigned byte_addr,
                                        input logic [255:0] fill_word);
      return beat_data(ADDR_W'(byte_addr));
    endfunction

    virtual function void write_beat(input longint unsigned byte_addr, input logic [255:0] data,
                                     input logic [31:0] strb, input int id, input int beat);
      check_beat(ADDR_W'(byte_addr), data, strb, beat);
    endfunction
  endclass

  // DRAM with random latency and backpressure, out of order across IDs, one read burst at a
  // time. Only the power-on reset clears it.
  amv_axi_dram #(
      .NAME("dram")
  ) dram (
      .clk    (clk),
      .rst_n  (por_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  initial begin
    address_content content;
    content = new();
    dram.content = content;
    dram.read_interleave = 1'b0;
    dram.check_w_after_aw = 1'b1;
    dram.r_valid_percent = 80;
    dram.b_valid_percent = 80;
    dram.read_latency_min = 0;
    dram.write_latency_min = 0;
    port_ready(100);
    memory_latency(30);
  end

  task automatic port_ready(int percent);
    dram.ar_ready_percent = percent;
    dram.aw_ready_percent = percent;
    dram.w_ready_percent = percent;
  endtask

  task automatic memory_latency(int cycles);
    dram.read_latency_max = cycles;
    dram.write_latency_max = cycles;
  endtask

  task automatic traffic(int cycles);
    read_pct  = 60;
    write_pct = 40;
    repeat (cycles) @(posedge clk);
  endtask

  // Core reset between edges at a random point, released on a clock edge, with
  // requests offered on the first edge after the release
  task automatic core_reset(int hold_cycles);
    int outstanding_reads;
    int outstanding_writes;
    int wait_cycles;
    outstanding_reads  = 0;
    outstanding_writes = 0;
    for (int id = 0; id < IDS; id++) begin
      outstanding_reads += core_reads[id].size();
      outstanding_writes += core_writes[id];
    end
    dropped_reads += outstanding_reads;
    dropped_writes += outstanding_writes;
    #(0.1 + 0.1 * $urandom_range(12));
    rst_n = 1'b0;
    epoch = epoch + 1'b1;
    read_pct = 100;
    write_pct = 100;
    repeat (hold_cycles) @(posedge clk);
    #0.4 rst_n = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (!(core_arvalid && core_arready) && !(core_awvalid && core_awready)) begin
      @(posedge clk);
      wait_cycles++;
    end
    $display(
        "  core reset with %0d reads and %0d writes open, first request taken after %0d cycles",
        outstanding_reads, outstanding_writes, wait_cycles + 1);
  endtask

  task automatic settle();
    read_pct  = 0;
    write_pct = 0;
    for (int wait_cycles = 0; wait_cycles < 5000; wait_cycles++) begin
      @(posedge clk);
      if (axi_idle && !core_arvalid && !core_awvalid && !core_wvalid) break;
    end
    repeat (5) @(posedge clk);
    if (!axi_idle) begin
      errors++;
      $display("port not idle after the traffic stopped");
    end
    for (int id = 0; id < IDS; id++) begin
      if (core_reads[id].size() != 0 || core_writes[id] != 0) begin
        errors++;
        $display("ID %0d: %0d reads and %0d writes never answered", id, core_reads[id].size(),
                 core_writes[id]);
      end
    end
  endtask

  initial begin
    $display("port guard test starts");
    #0.1;
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.4;
    por_n = 1'b1;
    rst_n = 1'b1;

    $display("phase traffic without resets");
    traffic(3000);
    rready_pct = 60;
    bready_pct = 60;
    port_ready(50);
    traffic(3000);
    settle();

    $display("phase core resets at random points");
    for (int n = 0; n < 60; n++) begin
      rready_pct = $urandom_range(50, 100);
      bready_pct = $urandom_range(50, 100);
      port_ready($urandom_range(30, 100));
      memory_latency($urandom_range(1, 60));
      traffic($urandom_range(5, 300));
      core_reset($urandom_range(1, 8));
    end
    traffic(1000);
    settle();

    $display("phase back-to-back resets");
    for (int n = 0; n < 10; n++) begin
      traffic($urandom_range(20, 60));
      core_reset(1);
      traffic(2);
      core_reset(2);
    end
    traffic(500);
    settle();

    $display("reads done %0d, writes done %0d, dropped at resets %0d reads and %0d writes",
             reads_done, writes_done, dropped_reads, dropped_writes);
    dram.check_idle();
    dram.report();
    errors += dram.error_count;
    $display("data beats %0d, strobe-free filler beats %0d, mismatches %0d", data_beats,
             filler_beats, errors);
    if (filler_beats == 0 || dropped_reads == 0 || dropped_writes == 0) begin
      $fatal(1, "TEST FAILED: no reset met a transaction in flight");
    end
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // Assertions held off up to the first clock edge, as the last process so that the
  // processes above keep their random seeds
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(clk, clk,)

endmodule
