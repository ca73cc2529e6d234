// Warp interpolation testbench
`timescale 1ns / 1ps

module tb_warp_interp;

  localparam int UNITS = 4;
  localparam int SPLAT_W = 140;
  localparam int SET_WORDS = 31;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int OUTSTANDING_MAX = 16;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic                     start;
  logic [            991:0] set_words;
  logic [              1:0] warp_slot;
  logic                     warp_valid;
  logic [             27:0] scratch;
  logic [             11:0] retire_row;
  logic                     done;
  logic                     tex_valid;
  logic                     tex_ready;
  logic [             31:0] tex_data;
  logic [        UNITS-1:0] splat_valid;
  logic [        UNITS-1:0] splat_ready;
  logic [UNITS*SPLAT_W-1:0] splat_data;
  logic                     arvalid;
  logic                     arready;
  logic [             39:0] araddr;
  logic [              7:0] arlen;
  logic                     rvalid;
  logic [            255:0] rdata;
  logic [              1:0] rresp;
  logic                     rlast;
  logic                     awready;
  logic                     wready;
  logic                     bvalid;
  logic [              3:0] bid;
  logic [              1:0] bresp;
  logic [              3:0] rid;

  // Case data
  logic [             31:0] texture      [    $];
  logic [      SPLAT_W-1:0] expected     [UNITS]   [$];
  int                       reset_after;
  int                       margin;

  longint slot_low;
  longint slot_high;

  int cycle;
  int case_cycle;
  int mismatches;
  int accepted;
  int done_count;
  int token_row[UNITS];
  int tex_index;
  int ready_percent[UNITS];
  bit tex_gaps;

  always #0.833 clk = ~clk;

  amv_warp_interp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wi_start     (start),
      .wi_abort     (1'b0),
      .wi_set       (set_words),
      .wi_warp_slot (warp_slot),
      .wi_warp_valid(warp_valid),
      .wi_scratch   (scratch),
      .wi_retire_row(retire_row),
      .wi_done      (done),
      .tex_valid    (tex_valid),
      .tex_ready    (tex_ready),
      .tex_data     (tex_data),
      .splat_valid  (splat_valid),
      .splat_ready  (splat_ready),
      .splat_data   (splat_data),
      .rd_arvalid   (arvalid),
      .rd_arready   (arready),
      .rd_araddr    (araddr),
      .rd_arlen     (arlen),
      .rd_rvalid    (rvalid),
      .rd_rdata     (rdata),
      .rd_rresp     (rresp),
      .rd_rlast     (rlast)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    case_cycle <= case_cycle + 1;
    if (case_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: case stuck after %0d cycles, %0d jobs taken", case_cycle, accepted);
    end
  end

  // Nothing is offered or taken in reset
  always @(posedge clk) begin
    if (!rst_n && (tex_ready || (splat_valid != '0) || arvalid)) begin
      $error("handshake active in reset");
      mismatches++;
    end
  end

  // Words never loaded read as a pattern of their address
  class address_fill extends amv_dram_pkg::amv_dram_content;
    virtual function logic [255:0] fill(input longint unsigned byte_addr,
                                        input logic [255:0] fill_word);
      logic [255:0] data;
      for (int word = 0; word < 8; word++) begin
        data[32*word+:32] = 32'h7FF0_0001 ^ 32'(byte_addr + 4 * word);
      end
      return data;
    endfunction
  endclass

  // Answer reads in order after a random latency
  amv_axi_dram #(
      .NAME("dram")
  ) dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (4'd0),
      .awaddr (40'd0),
      .awlen  (8'd0),
      .awsize (3'd5),
      .awburst(2'd1),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awvalid(1'b0),
      .awready(awready),
      .wdata  (256'd0),
      .wstrb  (32'd0),
      .wlast  (1'b0),
      .wvalid (1'b0),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (1'b1),
      .arid   (4'd0),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd5),
      .arburst(2'd1),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (1'b1)
  );

  initial begin
    address_fill content;
    content = new();
    dram.content = content;
    dram.ar_ready_percent = 70;
    dram.r_valid_percent = 100;
    dram.read_latency_min = 3;
    dram.read_latency_max = 30;
  end

  // Check every read request and the open read count
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      if ((araddr[4:0] != 5'd0) || (arlen != 8'd0) || (araddr < slot_low) || (araddr >= slot_high)) begin
        $error("illegal read %010h len %0d", araddr, arlen);
        mismatches++;
      end
      if (!warp_valid) begin
        $error("read %010h without a valid warp", araddr);
        mismatches++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && dram.outstanding_reads() > OUTSTANDING_MAX) begin
      $error("%0d reads outstanding", dram.outstanding_reads());
      mismatches++;
    end
  end

  // Texture source with gaps; data holds until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tex_valid <= 1'b0;
      tex_index <= 0;
    end else begin
      if (tex_valid && tex_ready) begin
        tex_index <= tex_index + 1;
      end
      if (!tex_valid || tex_ready) begin
        int next;
        next = tex_index + ((tex_valid && tex_ready) ? 1 : 0);
        if ((next < texture.size()) && (!tex_gaps || ($urandom_range(99) < 80))) begin
          tex_valid <= 1'b1;
          tex_data  <= texture[next];
        end else begin
          tex_valid <= 1'b0;
        end
      end
    end
  end

  // Sinks with random backpressure, checked record by record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splat_ready <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        splat_ready[unit] <= ($urandom_range(99) < ready_percent[unit]);
        if (splat_valid[unit] && splat_ready[unit]) begin
          logic [SPLAT_W-1:0] got;
          got = splat_data[unit*SPLAT_W+:SPLAT_W];
          accepted++;
          if (expected[unit].size() == 0) begin
            $error("unit %0d: unexpected job %035h", unit, got);
            mismatches++;
          end else begin
            if (got !== expected[unit][0]) begin
              if (mismatches < 20) begin
                $error("unit %0d job: got %035h expected %035h", unit, got, expected[unit][0]);
              end
              mismatches++;
            end
            void'(expected[unit].pop_front());
          end
          if (got[138]) begin
            token_row[unit] <= got[37:26];
          end
        end
      end
    end
  end

  // Window stand-in: retire a row once every unit has passed it by the margin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_row <= 12'd0;
    end else begin
      int low;
      low = token_row[0];
      for (int unit = 1; unit < UNITS; unit++) begin
        if (token_row[unit] < low) low = token_row[unit];
      end
      if ((int'(retire_row) + margin < low) && (retire_row != 12'd4095)) begin
        retire_row <= retire_row + 12'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (done) done_count++;
  end

  // Read one case from the build folder
  task automatic load_case(input string dir, input int index);
    int fd;
    int count;
    longint address;
    logic [31:0] value;
    logic [SPLAT_W-1:0] record;
    string name;

    name = $sformatf("%s/case%0d_cfg.hex", dir, index);
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    for (int word = 0; word < SET_WORDS; word++) begin
      void'($fscanf(fd, "%h", value));
      set_words[32*word+:32] = value;
    end
    for (int word = SET_WORDS; word < 31; word++) set_words[32*word+:32] = '0;
    void'($fscanf(fd, "%h", value));
    warp_slot = value[1:0];
    void'($fscanf(fd, "%h", value));
    warp_valid = value[0];
    void'($fscanf(fd, "%h", value));
    scratch = value[27:0];
    void'($fscanf(fd, "%h", value));
    reset_after = value;
    dram.clear_errors();
    void'($fscanf(fd, "%h", count));
    for (int beat = 0; beat < count; beat++) begin
      void'($fscanf(fd, "%h", address));
      dram.arm_error_range(address, address + 32, 2'b10, 1'b1, 1'b0, 0);
    end
    dram.clear_memory();
    void'($fscanf(fd, "%h", count));
    for (int word = 0; word < count; word++) begin
      void'($fscanf(fd, "%h %h", address, value));
      dram.write32(address, value);
    end
    $fclose(fd);
    margin = set_words[32*29+16+:6];
    slot_low = {scratch, 12'd0} + 40'h270_0000 + 40'h5_4000 * warp_slot;
    slot_high = slot_low + 40'h5_4000;

    name = $sformatf("%s/case%0d_tex.hex", dir, index);
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    texture.delete();
    void'($fscanf(fd, "%h", count));
    for (int pixel = 0; pixel < count; pixel++) begin
      void'($fscanf(fd, "%h", value));
      texture.push_back(value);
    end
    $fclose(fd);

    for (int unit = 0; unit < UNITS; unit++) begin
      name = $sformatf("%s/case%0d_unit%0d.hex", dir, index, unit);
      fd   = $fopen(name, "r");
      if (fd == 0) $fatal(1, "cannot open %s", name);
      expected[unit].delete();
      void'($fscanf(fd, "%h", count));
      for (int job = 0; job < count; job++) begin
        void'($fscanf(fd, "%h", record));
        expected[unit].push_back(record);
      end
      $fclose(fd);
    end
  endtask

  // Restart the source, sinks and window for a new frame
  task automatic clear_frame();
    for (int unit = 0; unit < UNITS; unit++) token_row[unit] = 0;
    accepted   = 0;
    done_count = 0;
    case_cycle = 0;
  endtask

  // Release reset and start in the first cycle after it
  task automatic reset_and_start();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Run one frame until done, checking every job
  task automatic run_frame(input int index);
    int first_mismatch = mismatches;
    wait (done_count == 1);
    repeat (20) @(negedge clk);
    for (int unit = 0; unit < UNITS; unit++) begin
      if (expected[unit].size() != 0) begin
        $error("case %0d unit %0d: %0d jobs missing at done", index, unit, expected[unit].size());
        mismatches++;
      end
    end
    if (done_count != 1) begin
      $error("case %0d: %0d done pulses", index, done_count);
      mismatches++;
    end
    $display("case %0d: %0d jobs in %0d cycles, %0d mismatches", index, accepted, case_cycle,
             mismatches - first_mismatch);
  endtask

  initial begin
    string dir;
    int cases;
    int fd;

    start = 1'b0;
    set_words = '0;
    warp_slot = '0;
    warp_valid = 1'b0;
    scratch = '0;
    tex_gaps = 1'b1;
    if (!$value$plusargs("build=%s", dir)) $fatal(1, "missing +build=<dir>");
    fd = $fopen({dir, "/cases.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.hex", dir);
    void'($fscanf(fd, "%h", cases));
    $fclose(fd);

    for (int index = 0; index < cases; index++) begin
      load_case(dir, index);
      for (int unit = 0; unit < UNITS; unit++) begin
        ready_percent[unit] = (index % 2 == 0) ? 40 + 15 * unit : 100 - 20 * unit;
      end
      tex_gaps = (index != 1);
      $display("case %0d: warp %s, slot %0d, %0d texture pixels", index,
               warp_valid ? "valid" : "absent", warp_slot, texture.size());

      // Cut the frame short with a core reset in mid-row, then run it whole
      if (reset_after != 0) begin
        clear_frame();
        reset_and_start();
        wait (accepted >= reset_after);
        @(negedge clk);
        rst_n = 1'b0;
        $display("case %0d: core reset after %0d jobs", index, accepted);
        load_case(dir, index);
      end

      clear_frame();
      reset_and_start();
      run_frame(index);
    end

    dram.report();
    mismatches += dram.error_count;
    if (mismatches != 0) $fatal(1, "%0d mismatches", mismatches);
    $display("TEST PASSED");
    $finish;
  end

endmodule
