// Read arbiter unit test

`timescale 1ns / 1ps

module tb_axi_rd_arb;

  localparam int CLIENTS = 7;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int LEN_W = 8;
  localparam int ID_W = 4;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int CLIENT_ROOM = 48;
  localparam int CHECK_W = 3;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic         [       CLIENTS-1:0] cl_arvalid;
  logic         [       CLIENTS-1:0] cl_arready;
  logic         [CLIENTS*ADDR_W-1:0] cl_araddr;
  logic         [ CLIENTS*LEN_W-1:0] cl_arlen;
  logic         [       CLIENTS-1:0] cl_rvalid;
  logic         [        DATA_W-1:0] cl_rdata;
  logic         [               1:0] cl_rresp;
  logic                              cl_rlast;
  logic                              illegal_valid;
  logic         [          ID_W-1:0] illegal_client;
  logic         [       CHECK_W-1:0] illegal_check;
  logic                              m_arvalid;
  logic                              m_arready;
  logic         [          ID_W-1:0] m_arid;
  logic         [        ADDR_W-1:0] m_araddr;
  logic         [         LEN_W-1:0] m_arlen;
  logic                              m_rvalid;
  logic                              m_rready;
  logic         [          ID_W-1:0] m_rid;
  logic         [        DATA_W-1:0] m_rdata;
  logic         [               1:0] m_rresp;
  logic                              m_rlast;

  int                                request_pct = 0;
  int                                latency_max = 20;
  int                                len_max = 15;
  int                                illegal_pct = 0;
  int                                illegal_owner = 3;
  int                                illegal_taken     [1<<CHECK_W] [2];
  int                                local_beats = 0;
  int                                cycle = 0;
  int                                errors = 0;
  int                                issued = 0;
  int                                grants            [   CLIENTS];
  int                                beats_checked = 0;
  int                                beat_index        [   CLIENTS];
  int                                beats_open        [   CLIENTS];

  `include "amv_arb_requests.svh"

  burst_t expected[CLIENTS][$];

  always #0.8335 clk = ~clk;

  amv_axi_rd_arb #(
      .CLIENTS(CLIENTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_arvalid    (cl_arvalid),
      .cl_arready    (cl_arready),
      .cl_araddr     (cl_araddr),
      .cl_arlen      (cl_arlen),
      .cl_rvalid     (cl_rvalid),
      .cl_rdata      (cl_rdata),
      .cl_rresp      (cl_rresp),
      .cl_rlast      (cl_rlast),
      .illegal_valid (illegal_valid),
      .illegal_client(illegal_client),
      .illegal_check (illegal_check),
      .m_arvalid     (m_arvalid),
      .m_arready     (m_arready),
      .m_arid        (m_arid),
      .m_araddr      (m_araddr),
      .m_arlen       (m_arlen),
      .m_rvalid      (m_rvalid),
      .m_rready      (m_rready),
      .m_rid         (m_rid),
      .m_rdata       (m_rdata),
      .m_rresp       (m_rresp),
      .m_rlast       (m_rlast)
  );

  // Memory contents and responses follow from the address
  function automatic logic [DATA_W-1:0] beat_data(logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = addr[36:5] * 32'h9e37_79b9 + w;
    return data;
  endfunction

  function automatic logic [1:0] beat_resp(logic [ADDR_W-1:0] addr);
    return (addr[12] && addr[9:5] == 5'd3) ? 2'd2 : 2'd0;
  endfunction

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Clients: each holds its request until taken and checks its own data in order
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always @(posedge clk or negedge rst_n) begin
      burst_t burst;
      if (!rst_n) begin
        cl_arvalid[c] <= 1'b0;
        cl_araddr[c*ADDR_W+:ADDR_W] <= '0;
        cl_arlen[c*LEN_W+:LEN_W] <= '0;
      end else if (!cl_arvalid[c] || cl_arready[c]) begin
        if ($urandom_range(99) < request_pct) begin
          if (c == illegal_owner && $urandom_range(99) < illegal_pct) begin
            burst = illegal_burst(c, CHECK_W'($urandom_range(1, (1 << CHECK_W) - 1)));
          end else begin
            burst = random_burst(c);
          end
          // Ask only for what the client's own buffer can take
          if (beats_open[c] + int'(burst.len) + 1 + (cl_arvalid[c] ? int'(cl_arlen[c*LEN_W+:LEN_W]) + 1 : 0) > CLIENT_ROOM) begin
            cl_arvalid[c] <= 1'b0;
          end else begin
            cl_arvalid[c] <= 1'b1;
          end
          cl_araddr[c*ADDR_W+:ADDR_W] <= burst.addr;
          cl_arlen[c*LEN_W+:LEN_W] <= burst.len;
        end else begin
          cl_arvalid[c] <= 1'b0;
        end
      end
    end

    always @(posedge clk) begin
      logic [ADDR_W-1:0] addr;
      if (!rst_n) begin
        expected[c].delete();
        beat_index[c] = 0;
        beats_open[c] = 0;
      end else begin
        if (cl_rvalid[c]) beats_open[c]--;
        if (cl_rvalid[c]) begin
          if (expected[c].size() == 0) begin
            errors++;
            $display("client %0d: data with no read outstanding", c);
          end else begin
            addr = expected[c][0].addr + ADDR_W'(beat_index[c] * 32);
            beats_checked++;
            // A local answer is zero data with SLVERR on each of its len + 1 beats
            if (expected[c][0].local_answer) begin
              local_beats++;
              if (cl_rdata !== '0 || cl_rresp !== RESP_SLVERR ||
                  cl_rlast !== (beat_index[c] == int'(expected[c][0].len))) begin
                errors++;
                $display("client %0d: local beat %0d of illegal %h wrong", c, beat_index[c],
                         expected[c][0].addr);
              end
            end else if (cl_rdata !== beat_data(
                    addr
                ) || cl_rresp !== beat_resp(
                    addr
                ) || cl_rlast !== (beat_index[c] == int'(expected[c][0].len))) begin
              errors++;
              $display("client %0d: beat %0d of %h wrong", c, beat_index[c], expected[c][0].addr);
            end
            if (beat_index[c] == int'(expected[c][0].len)) begin
              void'(expected[c].pop_front());
              beat_index[c] = 0;
            end else begin
              beat_index[c]++;
            end
          end
        end
        if (cl_arvalid[c] && cl_arready[c]) begin
          beats_open[c] += int'(cl_arlen[c*LEN_W+:LEN_W]) + 1;
          expected[c].push_back('{addr: cl_araddr[c*ADDR_W+:ADDR_W],
                                len: cl_arlen[c*LEN_W+:LEN_W],
                                id: ID_W'(c),
                                local_answer:
                                !
                                amv_axi_rules::burst_legal
                                (
                                    64'(cl_araddr[c*ADDR_W+:ADDR_W]), cl_arlen[c*LEN_W+:LEN_W]
                                )
                                });
          if (expected[c][$].local_answer) begin
            illegal_taken[expected_checks(
                cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W]
            )][expected[c].size()>1]++;
            reports.push_back(
                '{client: c,
                check: expected_checks(cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W])});
          end
          grants[c]++;
        end
      end
    end
  end

  // Data and beat responses of the DRAM follow from the address
  class address_content extends amv_dram_pkg::amv_dram_content;
    virtual function logic [255:0] fill(input longint unsigned byte_addr,
                                        input logic [255:0] fill_word);
      return beat_data(ADDR_W'(byte_addr));
    endfunction

    virtual function logic [1:0] read_response(input longint unsigned byte_addr);
      return beat_resp(ADDR_W'(byte_addr));
    endfunction
  endclass

  // DRAM with random latency and address backpressure, bursts of different IDs out of order
  logic awready, wready, bvalid;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;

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
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (3'd5),
      .arburst(2'd1),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

  initial begin
    address_content content;
    content = new();
    dram.content = content;
    dram.read_interleave = 1'b0;
    dram.ar_ready_percent = 100;
    dram.r_valid_percent = 100;
    dram.read_latency_min = 0;
    dram.read_latency_max = latency_max;
  end

  // The arbiter issues only the IDs of its clients
  always @(posedge clk) begin
    if (rst_n && m_arvalid && m_arready && m_arid >= CLIENTS) begin
      errors++;
      $display("read with ID %0d issued", m_arid);
    end
  end

  task automatic phase(string name, int request, int arready, int rvalid, int cycles);
    $display("phase %s: requests %0d%%, arready %0d%%, rvalid %0d%%", name, request, arready,
             rvalid);
    request_pct = request;
    dram.ar_ready_percent = arready;
    dram.r_valid_percent = rvalid;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic settle();
    request_pct = 0;
    dram.ar_ready_percent = 100;
    dram.r_valid_percent = 100;
    for (int wait_cycles = 0; wait_cycles < 4000; wait_cycles++) begin
      @(posedge clk);
      if (cl_arvalid == 0 && m_arvalid == 0 && !m_rvalid && dram.outstanding_reads() == 0) break;
    end
    repeat (latency_max + 10) @(posedge clk);
    for (int c = 0; c < CLIENTS; c++) begin
      if (expected[c].size() != 0) begin
        errors++;
        $display("client %0d: %0d reads never completed", c, expected[c].size());
      end
    end
  endtask

  // Reset everything between edges while bursts are in flight
  task automatic reset_in_traffic();
    $display("reset in mid-traffic with %0d reads issued", issued);
    request_pct = 100;
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && m_arvalid && m_arready) issued++;
  end

  initial begin
    int issued_before;
    $display("read arbiter test starts");
    #0.1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;

    phase("light", 10, 100, 100, 2000);
    phase("backpressure", 40, 40, 60, 4000);
    phase("saturated", 100, 70, 100, 4000);
    settle();

    // Every cycle one burst while all clients request and the port takes all
    $display("phase back-to-back issue");
    request_pct = 100;
    dram.ar_ready_percent = 100;
    len_max = 0;
    repeat (20) @(posedge clk);
    issued_before = issued;
    repeat (500) @(posedge clk);
    if (issued - issued_before < 500) begin
      errors++;
      $display("only %0d reads issued in 500 cycles", issued - issued_before);
    end
    if (grants[0] == 0) errors++;
    settle();
    len_max = 15;

    // Illegal requests of every kind from one client while the others run
    for (int owner = 2; owner <= 6; owner += 4) begin
      illegal_owner = owner;
      illegal_pct   = 40;
      $display("phase illegal requests from client %0d", owner);
      phase("illegal, light", 5, 100, 100, 12000);
      phase("illegal, busy", 50, 70, 80, 6000);
      settle();
      if (reports.size() != 0) begin
        errors++;
        $display("%0d illegal requests never reported", reports.size());
      end
    end
    illegal_pct = 0;
    for (int check = 1; check < (1 << CHECK_W); check++) begin
      $display("illegal checks %b: %0d taken with no earlier burst open, %0d behind open bursts",
               CHECK_W'(check), illegal_taken[check][0], illegal_taken[check][1]);
      if (illegal_taken[check][0] == 0 || illegal_taken[check][1] == 0) begin
        errors++;
        $display("illegal checks %b not covered in both cases", CHECK_W'(check));
      end
    end
    $display("local error beats checked %0d", local_beats);

    phase("before reset", 60, 60, 80, 1000);
    reset_in_traffic();
    if (illegal_valid) errors++;
    phase("after reset", 60, 80, 80, 3000);
    settle();

    for (int c = 0; c < CLIENTS; c++) $display("client %0d: %0d bursts granted", c, grants[c]);
    dram.check_idle();
    dram.report();
    errors += dram.error_count;
    $display("reads issued %0d, beats checked %0d, mismatches %0d", issued, beats_checked, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
