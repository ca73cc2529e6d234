// Bus-functional model self-test

`timescale 1ns / 1ps

module tb_bfm;

  localparam realtime CLOCK_HALF = 0.8335;
  localparam realtime DRIVE_DELAY = 0.1;
  localparam logic [39:0] SLOT_BASE = 40'h00_1000_0000;
  localparam int SLOT_BYTES = 512;
  localparam int SLOTS = 48;
  localparam int FRAME_W = 37;
  localparam int FRAME_H = 9;

  typedef struct {
    logic [3:0] id;
    int slot;
    logic [7:0] len;
    int serial;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string build_dir;

  always #(CLOCK_HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > 400_000) $fatal(1, "tb_bfm: watchdog expired");
  end

  function automatic void fail(input string text);
    $error("tb_bfm: %s", text);
    errors++;
  endfunction

  //----------------------------------------------------------------------------
  // AXI master driven by this testbench

  logic [3:0] awid = '0;
  logic [39:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = 3'd5;
  logic [1:0] awburst = 2'b01;
  logic [3:0] awcache = 4'b0011;
  logic [2:0] awprot = 3'b000;
  logic awvalid = 1'b0;
  logic awready;
  logic [255:0] wdata = '0;
  logic [31:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b1;
  logic [3:0] arid = '0;
  logic [39:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = 3'd5;
  logic [1:0] arburst = 2'b01;
  logic [3:0] arcache = 4'b0011;
  logic [2:0] arprot = 3'b000;
  logic arvalid = 1'b0;
  logic arready;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b1;

  amv_axi_dram dram (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot(awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  // Content hooks: a fill from the address, errors by slot and by ID, and a log of write beats
  localparam int FILL_SLOT = 50;
  localparam int ERROR_SLOT = 51;
  localparam int REFUSED_SLOT = 52;
  localparam int LOGGED_SLOT = 53;
  localparam logic [3:0] REFUSED_ID = 4'd2;

  typedef struct {
    longint unsigned addr;
    logic [255:0] data;
    int beat;
  } logged_beat_t;

  function automatic logic [255:0] address_pattern(input longint unsigned byte_addr);
    logic [255:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = 32'(byte_addr) ^ (32'h5A00_0000 + i);
    return word;
  endfunction

  class test_content extends amv_dram_pkg::amv_dram_content;
    logged_beat_t logged[$];

    virtual function logic [255:0] fill(input longint unsigned byte_addr,
                                        input logic [255:0] fill_word);
      return address_pattern(byte_addr);
    endfunction

    virtual function logic [1:0] read_response(input longint unsigned byte_addr);
      return byte_addr >= slot_addr(ERROR_SLOT) && byte_addr < slot_addr(ERROR_SLOT + 1) ?
          2'd2 : 2'd0;
    endfunction

    virtual function logic [1:0] write_response(input longint unsigned byte_addr, input int len,
                                                input int id);
      return id == REFUSED_ID ? 2'd2 : 2'd0;
    endfunction

    virtual function void write_beat(input longint unsigned byte_addr, input logic [255:0] data,
                                     input logic [31:0] strb, input int id, input int beat);
      logged.push_back('{byte_addr, data, beat});
    endfunction
  endclass

  // Expected memory, one word per beat of each slot
  logic [255:0] expected[int][int];
  read_t reads_open[$];
  int read_serial = 0;
  int reads_done = 0;
  int reads_passed = 0;
  bit check_reads = 1'b1;
  logic [1:0] expected_rresp = 2'b00;
  int writes_open = 0;
  logic [1:0] last_bresp;
  int beat_in_burst[16];

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  function automatic logic [39:0] slot_addr(input int slot);
    return SLOT_BASE + 40'(slot * SLOT_BYTES);
  endfunction

  task automatic write_slot(input logic [3:0] id, input int slot, input int beats,
                            input bit update_model);
    logic [255:0] words[$];
    for (int i = 0; i < beats; i++) words.push_back(random_word());
    if (update_model) foreach (words[i]) expected[slot][i] = words[i];

    // Address
    @(posedge clk);
    #(DRIVE_DELAY);
    awvalid = 1'b1;
    awid = id;
    awaddr = slot_addr(slot);
    awlen = 8'(beats - 1);
    do @(posedge clk); while (!awready);
    #(DRIVE_DELAY);
    awvalid = 1'b0;
    writes_open++;

    // Data, with random gaps
    foreach (words[i]) begin
      wvalid = 1'b0;
      while ($urandom_range(3, 0) == 0) begin
        @(posedge clk);
        #(DRIVE_DELAY);
      end
      wvalid = 1'b1;
      wdata = words[i];
      wstrb = '1;
      wlast = (i == beats - 1);
      do @(posedge clk); while (!wready);
      #(DRIVE_DELAY);
    end
    wvalid = 1'b0;
    wlast = 1'b0;
  endtask

  task automatic read_slot(input logic [3:0] id, input int slot, input int beats);
    read_t entry;
    @(posedge clk);
    #(DRIVE_DELAY);
    arvalid = 1'b1;
    arid = id;
    araddr = slot_addr(slot);
    arlen = 8'(beats - 1);
    do @(posedge clk); while (!arready);
    #(DRIVE_DELAY);
    arvalid = 1'b0;
    entry.id = id;
    entry.slot = slot;
    entry.len = 8'(beats - 1);
    entry.serial = read_serial++;
    reads_open.push_back(entry);
  endtask

  // Responses: every burst of an ID returns in issue order, with its data and rlast
  always @(posedge clk) begin
    if (rst_n) begin
      if (bvalid && bready) begin
        writes_open--;
        last_bresp = bresp;
      end
      if (rvalid && rready) begin
        automatic int index = -1;
        foreach (reads_open[i]) begin
          if (reads_open[i].id == rid) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          fail($sformatf("read data for id %0d with no read open", rid));
        end else begin
          automatic read_t entry = reads_open[index];
          automatic int beat = beat_in_burst[rid];
          if (check_reads) begin
            if (rdata !== expected[entry.slot][beat]) begin
              fail($sformatf("slot %0d beat %0d id %0d: data mismatch", entry.slot, beat, rid));
            end
            if (rresp !== expected_rresp) fail($sformatf("rresp %0d, expected %0d", rresp, expected_rresp));
          end
          if (rlast !== (beat == entry.len)) fail($sformatf("rlast %b on beat %0d of %0d", rlast, beat, entry.len + 1));
          beat_in_burst[rid] = beat + 1;
          if (beat == entry.len) begin
            foreach (reads_open[i]) if (i < index && reads_open[i].id != rid) reads_passed++;
            reads_open.delete(index);
            beat_in_burst[rid] = 0;
            reads_done++;
          end
        end
      end
    end
  end

  task automatic wait_responses(input int max_cycles);
    int cycles = 0;
    while (writes_open != 0 || reads_open.size() != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > max_cycles) begin
        fail($sformatf("%0d writes and %0d reads still open", writes_open, reads_open.size()));
        break;
      end
    end
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  //----------------------------------------------------------------------------
  // Stream source to sink

  logic [31:0] tdata;
  logic tuser;
  logic tlast;
  logic tvalid;
  logic tready;

  amv_axis_source source (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(tdata),
      .tuser(tuser),
      .tlast(tlast),
      .tvalid(tvalid),
      .tready(tready)
  );

  amv_axis_sink sink (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(tdata),
      .tuser(tuser),
      .tlast(tlast),
      .tvalid(tvalid),
      .tready(tready)
  );

  //----------------------------------------------------------------------------
  // APB master against a register file with one wait state

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] apb_regs[16];

  amv_apb_master apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
      foreach (apb_regs[i]) apb_regs[i] <= '0;
    end else if (pready) begin
      pready <= 1'b0;
    end else if (psel && penable) begin
      pready <= 1'b1;
      pslverr <= paddr >= 16'h40;
      prdata <= (!pwrite && paddr < 16'h40) ? apb_regs[paddr[5:2]] : '0;
      if (pwrite && paddr < 16'h40) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (pstrb[lane]) apb_regs[paddr[5:2]][8*lane+:8] <= pwdata[8*lane+:8];
        end
      end
    end
  end

  //----------------------------------------------------------------------------
  // Run

  initial begin
    int fd;
    int protocol_errors;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/unit/bfm";
    $display("tb_bfm: reset");
    repeat (4) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;

    $display("tb_bfm: random bursts written and read back");
    dram.read_latency_max = 60;
    dram.write_latency_max = 60;
    for (int slot = 0; slot < SLOTS; slot++) begin
      write_slot(4'($urandom_range(3, 0)), slot, $urandom_range(16, 1), 1'b1);
    end
    wait_responses(20000);
    for (int slot = 0; slot < SLOTS; slot++) begin
      read_slot(4'($urandom_range(3, 0)), slot, expected[slot].size());
    end
    wait_responses(20000);
    $display("tb_bfm: %0d reads, %0d passed an older read of another id", reads_done, reads_passed);
    if (reads_passed == 0) fail("no read ever passed an older read of another id");
    foreach (expected[slot, beat]) begin
      if (dram.read_word(slot_addr(slot) + 40'(32 * beat)) !== expected[slot][beat]) begin
        fail($sformatf("memory word %0d of slot %0d differs", beat, slot));
      end
    end

    $display("tb_bfm: a read passes a buffered write of another id");
    dram.write_latency_min = 300;
    dram.write_latency_max = 300;
    dram.read_latency_min = 4;
    dram.read_latency_max = 8;
    write_slot(4'd1, 0, 2, 1'b0);
    read_slot(4'd2, 0, 2);
    while (reads_open.size() != 0) @(posedge clk);
    if (writes_open == 0) fail("the write response came before the read completed");
    wait_responses(2000);
    for (int beat = 0; beat < 2; beat++) expected[0][beat] = dram.read_word(slot_addr(0) + 40'(32 * beat));
    read_slot(4'd2, 0, 2);
    wait_responses(2000);
    dram.write_latency_min = 2;
    dram.write_latency_max = 60;

    $display("tb_bfm: injected error responses");
    dram.arm_error_range(slot_addr(5), slot_addr(6), 2'd2, 1'b1, 1'b0, 1);
    expected_rresp = 2'd2;
    read_slot(4'd0, 5, expected[5].size());
    wait_responses(2000);
    expected_rresp = 2'd0;
    read_slot(4'd0, 5, expected[5].size());
    wait_responses(2000);
    dram.arm_error_id(4'd3, 2'd3, 1'b0, 1'b1, 0);
    write_slot(4'd3, 6, 4, 1'b0);
    wait_responses(2000);
    if (last_bresp !== 2'd3) fail($sformatf("bresp %0d, expected DECERR", last_bresp));
    read_slot(4'd0, 6, expected[6].size());
    wait_responses(2000);
    dram.clear_errors();

    $display("tb_bfm: protocol checks fire");
    dram.report_errors = 1'b0;
    check_reads = 1'b0;
    protocol_errors = dram.error_count;
    @(posedge clk);
    #(DRIVE_DELAY);
    arvalid = 1'b1;
    arid = 4'd0;
    araddr = 40'h00_1000_0FE0;
    arlen = 8'd1;
    do @(posedge clk); while (!arready);
    #(DRIVE_DELAY);
    araddr = 40'h00_1000_2000;
    arlen = 8'd16;
    do @(posedge clk); while (!arready);
    #(DRIVE_DELAY);
    arvalid = 1'b0;
    reads_open.push_back('{4'd0, 0, 8'd1, read_serial++});
    reads_open.push_back('{4'd0, 0, 8'd16, read_serial++});
    awvalid = 1'b1;
    awid = 4'd0;
    awaddr = slot_addr(10);
    awlen = 8'd1;
    wvalid = 1'b1;
    wlast = 1'b1;
    do @(posedge clk); while (!(awready || wready));
    fork
      begin
        while (!awready) @(posedge clk);
        #(DRIVE_DELAY);
        awvalid = 1'b0;
      end
      begin
        while (!wready) @(posedge clk);
        #(DRIVE_DELAY);
        wlast = 1'b0;
        do @(posedge clk); while (!wready);
        #(DRIVE_DELAY);
        wvalid = 1'b0;
      end
    join
    writes_open++;
    wait_responses(4000);
    protocol_errors = dram.error_count - protocol_errors;
    $display("tb_bfm: %0d protocol checks fired", protocol_errors);
    if (protocol_errors != 4) fail($sformatf("%0d protocol checks fired, expected 4", protocol_errors));
    dram.error_count = 0;
    dram.report_errors = 1'b1;
    dram.check_idle();

    $display("tb_bfm: content hooks");
    begin
      test_content content;
      content = new();
      dram.content = content;
      check_reads = 1'b1;

      // Read unwritten words as the fill
      for (int beat = 0; beat < 4; beat++) begin
        expected[FILL_SLOT][beat] = address_pattern(slot_addr(FILL_SLOT) + 32 * beat);
        expected[ERROR_SLOT][beat] = address_pattern(slot_addr(ERROR_SLOT) + 32 * beat);
      end
      read_slot(4'd1, FILL_SLOT, 4);
      wait_responses(2000);

      // Answer every beat of one slot with SLVERR
      expected_rresp = 2'd2;
      read_slot(4'd1, ERROR_SLOT, 4);
      wait_responses(2000);
      expected_rresp = 2'd0;

      // Refuse the writes of one ID, so that memory keeps the fill
      write_slot(REFUSED_ID, REFUSED_SLOT, 2, 1'b0);
      wait_responses(2000);
      if (last_bresp !== 2'd2) fail($sformatf("bresp %0d for the refused ID, expected SLVERR", last_bresp));
      for (int beat = 0; beat < 2; beat++) begin
        if (dram.read_word(slot_addr(REFUSED_SLOT) + 40'(32 * beat)) !==
            address_pattern(slot_addr(REFUSED_SLOT) + 32 * beat)) begin
          fail($sformatf("refused write changed beat %0d", beat));
        end
      end

      // Hand every write beat to the hook with its address and place in the burst
      content.logged.delete();
      write_slot(4'd1, LOGGED_SLOT, 3, 1'b1);
      wait_responses(2000);
      if (content.logged.size() != 3) fail($sformatf("%0d write beats logged, expected 3", content.logged.size()));
      foreach (content.logged[i]) begin
        if (content.logged[i].addr != slot_addr(LOGGED_SLOT) + 32 * i ||
            content.logged[i].beat != i || content.logged[i].data !== expected[LOGGED_SLOT][i]) begin
          fail($sformatf("logged write beat %0d differs", i));
        end
      end
      dram.content = null;
    end

    $display("tb_bfm: unwritten reads fail when asked to");
    dram.report_errors = 1'b0;
    dram.unwritten_fails = 1'b1;
    protocol_errors = dram.error_count;
    for (int beat = 0; beat < 2; beat++) expected[FILL_SLOT + 4][beat] = '0;
    read_slot(4'd0, FILL_SLOT + 4, 2);
    wait_responses(2000);
    protocol_errors = dram.error_count - protocol_errors;
    if (protocol_errors != 2) fail($sformatf("%0d unwritten reads reported, expected 2", protocol_errors));
    dram.unwritten_fails = 1'b0;
    dram.error_count = 0;
    dram.report_errors = 1'b1;

    $display("tb_bfm: write ready waits for an address");
    dram.w_ready_needs_address = 1'b1;
    dram.w_ready_percent = 100;

    // Skip the ready drawn before the setting took effect
    repeat (2) @(posedge clk);
    repeat (20) begin
      @(posedge clk);
      if (wready) fail("wready raised with no write address open");
    end
    dram.b_valid_percent = 30;
    write_slot(4'd2, 20, 4, 1'b1);
    write_slot(4'd3, 21, 4, 1'b1);
    wait_responses(2000);
    read_slot(4'd0, 20, 4);
    read_slot(4'd1, 21, 4);
    wait_responses(2000);
    dram.w_ready_needs_address = 1'b0;
    dram.b_valid_percent = 100;
    dram.w_ready_percent = 70;

    $display("tb_bfm: address and word pairs from a file");
    fd = $fopen({build_dir, "/pairs.hex"}, "w");
    if (fd == 0) $fatal(1, "tb_bfm: cannot write %s/pairs.hex", build_dir);
    $fdisplay(fd, "%010h %064h", slot_addr(30), {8{32'h1357_9BDF}});
    $fdisplay(fd, "%010h %064h", slot_addr(30) + 40'd32, {8{32'h2468_ACE0}});
    $fclose(fd);
    if (dram.load_file_pairs({build_dir, "/pairs.hex"}) != 2) fail("pairs file not loaded whole");
    if (dram.read_word(slot_addr(30)) !== {8{32'h1357_9BDF}} ||
        dram.read_word(slot_addr(30) + 40'd32) !== {8{32'h2468_ACE0}}) begin
      fail("pairs file loaded wrong words");
    end
    dram.check_idle();

    $display("tb_bfm: stream frames with gaps and backpressure");
    fd = $fopen({build_dir, "/frame.hex"}, "w");
    if (fd == 0) $fatal(1, "tb_bfm: cannot write %s/frame.hex", build_dir);
    for (int i = 0; i < FRAME_W * FRAME_H; i++) $fdisplay(fd, "%08h", $urandom() & 32'h3FFF_FFFF);
    $fclose(fd);
    source.valid_percent = 70;
    sink.ready_percent = 60;
    repeat (2) begin
      sink.expect_frame_file({build_dir, "/frame.hex"}, FRAME_W, FRAME_H);
      source.send_frame_file({build_dir, "/frame.hex"}, FRAME_W, FRAME_H);
    end
    sink.wait_frames(2, 10000);
    sink.check_done();
    if (sink.mismatches != 0) fail($sformatf("%0d stream mismatches", sink.mismatches));

    $display("tb_bfm: a short line is seen by the sink");
    sink.strict = 1'b0;
    sink.expect_frame_file({build_dir, "/frame.hex"}, FRAME_W, FRAME_H);
    source.inject_line_length(3, -2);
    source.send_frame_file({build_dir, "/frame.hex"}, FRAME_W, FRAME_H);
    repeat (20) @(posedge clk);
    if (sink.mismatches == 0) fail("the short line went unnoticed");
    sink.clear_expected();

    $display("tb_bfm: APB writes, strobes and reads");
    apb.write_expect(16'h0004, 32'hDEAD_BEEF, 4'hF, 1'b0);
    apb.write_expect(16'h0004, 32'h1122_3344, 4'h5, 1'b0);
    apb.read_expect(16'h0004, 32'hDE22_BE44, 32'hFFFF_FFFF, 1'b0);
    apb.read_expect(16'h0100, 32'h0, 32'hFFFF_FFFF, 1'b1);
    apb.write_expect(16'h0100, 32'h1, 4'hF, 1'b1);

    // Summary
    dram.report();
    errors += dram.error_count + sink.error_count + apb.error_count;
    $display("tb_bfm: %0d errors", errors);
    if (errors != 0) $fatal(1, "TEST FAILED: tb_bfm");
    $display("TEST PASSED");
    $finish;
  end

endmodule
