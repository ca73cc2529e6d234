// Write arbiter unit test

`timescale 1ns / 1ps

module tb_axi_wr_arb;

  localparam int CLIENTS = 7;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int LEN_W = 8;
  localparam int ID_W = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CHECK_W = 3;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b1;
  logic    [       CLIENTS-1:0] cl_awvalid;
  logic    [       CLIENTS-1:0] cl_awready;
  logic    [CLIENTS*ADDR_W-1:0] cl_awaddr;
  logic    [ CLIENTS*LEN_W-1:0] cl_awlen;
  logic    [       CLIENTS-1:0] cl_wvalid;
  logic    [       CLIENTS-1:0] cl_wready;
  logic    [CLIENTS*DATA_W-1:0] cl_wdata;
  logic    [CLIENTS*STRB_W-1:0] cl_wstrb;
  logic    [       CLIENTS-1:0] cl_bvalid;
  logic    [               1:0] cl_bresp;
  logic                         illegal_valid;
  logic    [          ID_W-1:0] illegal_client;
  logic    [       CHECK_W-1:0] illegal_check;
  logic                         m_awvalid;
  logic                         m_awready;
  logic    [          ID_W-1:0] m_awid;
  logic    [        ADDR_W-1:0] m_awaddr;
  logic    [         LEN_W-1:0] m_awlen;
  logic                         m_wvalid;
  logic                         m_wready;
  logic    [        DATA_W-1:0] m_wdata;
  logic    [        STRB_W-1:0] m_wstrb;
  logic                         m_wlast;
  logic                         m_bvalid;
  logic                         m_bready;
  logic    [          ID_W-1:0] m_bid;
  logic    [               1:0] m_bresp;

  int                           request_pct = 0;
  int                           wstall_pct = 0;
  int                           len_max = 15;
  int                           illegal_pct = 0;
  int                           illegal_owner = 3;
  int                           illegal_taken       [1<<CHECK_W] [2];
  int                           local_responses = 0;
  int                           local_beats = 0;
  int                           cycle = 0;
  int                           errors = 0;
  int                           grants              [   CLIENTS];
  int                           beats_written = 0;
  int                           responses = 0;
  int                           send_beat           [   CLIENTS];

  `include "amv_arb_requests.svh"

  burst_t to_send[CLIENTS][$];
  burst_t to_answer[CLIENTS][$];

  always #0.8335 clk = ~clk;

  amv_axi_wr_arb #(
      .CLIENTS(CLIENTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_awvalid    (cl_awvalid),
      .cl_awready    (cl_awready),
      .cl_awaddr     (cl_awaddr),
      .cl_awlen      (cl_awlen),
      .cl_wvalid     (cl_wvalid),
      .cl_wready     (cl_wready),
      .cl_wdata      (cl_wdata),
      .cl_wstrb      (cl_wstrb),
      .cl_bvalid     (cl_bvalid),
      .cl_bresp      (cl_bresp),
      .illegal_valid (illegal_valid),
      .illegal_client(illegal_client),
      .illegal_check (illegal_check),
      .m_awvalid     (m_awvalid),
      .m_awready     (m_awready),
      .m_awid        (m_awid),
      .m_awaddr      (m_awaddr),
      .m_awlen       (m_awlen),
      .m_wvalid      (m_wvalid),
      .m_wready      (m_wready),
      .m_wdata       (m_wdata),
      .m_wstrb       (m_wstrb),
      .m_wlast       (m_wlast),
      .m_bvalid      (m_bvalid),
      .m_bready      (m_bready),
      .m_bid         (m_bid),
      .m_bresp       (m_bresp)
  );

  // Data, strobes and responses follow from the address
  function automatic logic [DATA_W-1:0] beat_data(logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = addr[36:5] * 32'h85eb_ca6b + w;
    return data;
  endfunction

  function automatic logic [STRB_W-1:0] beat_strb(logic [ADDR_W-1:0] addr);
    return addr[8:5] == 4'd7 ? {addr[36:21], addr[20:5]} : {STRB_W{1'b1}};
  endfunction

  function automatic logic [1:0] burst_resp(logic [ADDR_W-1:0] addr);
    return addr[12] && addr[7:5] == 3'd5 ? 2'd2 : 2'd0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Clients: an address only for a burst whose data is ready, data in address order
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always @(posedge clk or negedge rst_n) begin
      burst_t burst;
      if (!rst_n) begin
        cl_awvalid[c] <= 1'b0;
        cl_awaddr[c*ADDR_W+:ADDR_W] <= '0;
        cl_awlen[c*LEN_W+:LEN_W] <= '0;
      end else if (!cl_awvalid[c] || cl_awready[c]) begin
        if ($urandom_range(99) < request_pct) begin
          if (c == illegal_owner && $urandom_range(99) < illegal_pct) begin
            burst = illegal_burst(c, CHECK_W'($urandom_range(1, (1 << CHECK_W) - 1)));
          end else begin
            burst = random_burst(c);
          end
          cl_awvalid[c] <= 1'b1;
          cl_awaddr[c*ADDR_W+:ADDR_W] <= burst.addr;
          cl_awlen[c*LEN_W+:LEN_W] <= burst.len;
        end else begin
          cl_awvalid[c] <= 1'b0;
        end
      end
    end

    always @(posedge clk) begin
      logic   [ADDR_W-1:0] addr;
      burst_t              accepted;
      if (!rst_n) begin
        to_send[c].delete();
        to_answer[c].delete();
        send_beat[c] = 0;
        cl_wvalid[c] <= 1'b0;
      end else begin
        if (cl_wvalid[c] && cl_wready[c]) begin
          if (to_send[c][0].local_answer) local_beats++;
          if (send_beat[c] == int'(to_send[c][0].len)) begin
            void'(to_send[c].pop_front());
            send_beat[c] = 0;
          end else begin
            send_beat[c]++;
          end
        end
        if (cl_awvalid[c] && cl_awready[c]) begin
          accepted = '{
              addr: cl_awaddr[c*ADDR_W+:ADDR_W],
              len: cl_awlen[c*LEN_W+:LEN_W],
              id: ID_W'(c),
              local_answer:
              !
              amv_axi_rules::burst_legal
              (
                64'(cl_awaddr[c*ADDR_W+:ADDR_W]), cl_awlen[c*LEN_W+:LEN_W]
              )
          };
          if (accepted.local_answer) begin
            illegal_taken[expected_checks(accepted.addr, accepted.len)][to_answer[c].size()>0]++;
            reports.push_back('{client: c, check: expected_checks(accepted.addr, accepted.len)});
          end
          to_send[c].push_back(accepted);
          to_answer[c].push_back(accepted);
          grants[c]++;
        end
        if (cl_bvalid[c]) begin
          if (to_answer[c].size() == 0) begin
            errors++;
            $display("client %0d: response with no write outstanding", c);
          end else if (to_answer[c][0].local_answer) begin
            // A local answer is SLVERR, and only after every data beat of its burst was taken
            local_responses++;
            if (cl_bresp !== RESP_SLVERR || (to_send[c].size() > 0 && to_send[c][0] == to_answer[c][0])) begin
              errors++;
              $display("client %0d: local response %0d for illegal %h, or before its data", c,
                       cl_bresp, to_answer[c][0].addr);
            end
            void'(to_answer[c].pop_front());
          end else begin
            if (cl_bresp !== burst_resp(to_answer[c][0].addr)) begin
              errors++;
              $display("client %0d: response %0d for %h", c, cl_bresp, to_answer[c][0].addr);
            end
            void'(to_answer[c].pop_front());
          end
        end

        // Present the next beat; a stall is allowed only between bursts
        if (!cl_wvalid[c] || cl_wready[c]) begin
          if (to_send[c].size() > 0 && !(send_beat[c] == 0 && $urandom_range(
                  99
              ) < wstall_pct)) begin
            addr = to_send[c][0].addr + ADDR_W'(send_beat[c] * 32);
            cl_wvalid[c] <= 1'b1;
            cl_wdata[c*DATA_W+:DATA_W] <= beat_data(addr);
            cl_wstrb[c*STRB_W+:STRB_W] <= beat_strb(addr);
          end else begin
            cl_wvalid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Check one data beat at the DRAM against its address
  function automatic void check_beat(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                                     logic [STRB_W-1:0] strb, int id);
    if (data !== beat_data(addr) || strb !== beat_strb(addr)) begin
      errors++;
      $display("write beat at %h from client %0d wrong", addr, id);
    end
  endfunction

  // Write responses of the DRAM follow from the address, and every beat is checked
  class address_content extends amv_dram_pkg::amv_dram_content;
    virtual function logic [1:0] write_response(input longint unsigned byte_addr, input int len,
                                                input int id);
      return burst_resp(ADDR_W'(byte_addr));
    endfunction

    virtual function void write_beat(input longint unsigned byte_addr, input logic [255:0] data,
                                     input logic [31:0] strb, input int id, input int beat);
      check_beat(ADDR_W'(byte_addr), data, strb, id);
    endfunction
  endclass

  // DRAM that takes data only for an accepted address, as the port guard does, and answers
  // per ID in order. The arbiter may present a beat while its address still waits for
  // m_awready, which AXI allows.
  logic arready, rvalid, rlast;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;

  amv_axi_dram #(
      .NAME("dram")
  ) dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (3'd5),
      .awburst(2'd1),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (4'd0),
      .araddr (40'd0),
      .arlen  (8'd0),
      .arsize (3'd5),
      .arburst(2'd1),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(1'b0),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (1'b1)
  );

  initial begin
    address_content content;
    content = new();
    dram.content = content;
    dram.w_ready_needs_address = 1'b1;
    dram.check_w_after_aw = 1'b1;
    dram.aw_ready_percent = 100;
    dram.w_ready_percent = 100;
    dram.b_valid_percent = 100;
    dram.write_latency_min = 0;
    dram.write_latency_max = 12;
  end

  // Count data beats and responses at the port
  always @(posedge clk) begin
    if (rst_n && m_wvalid && m_wready) beats_written++;
    if (rst_n && m_bvalid && m_bready) responses++;
  end

  task automatic phase(string name, int request, int awready, int wready, int cycles);
    $display("phase %s: requests %0d%%, awready %0d%%, wready %0d%%", name, request, awready,
             wready);
    request_pct = request;
    dram.aw_ready_percent = awready;
    dram.w_ready_percent = wready;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic settle();
    request_pct = 0;
    dram.aw_ready_percent = 100;
    dram.w_ready_percent = 100;
    dram.b_valid_percent = 100;
    for (int wait_cycles = 0; wait_cycles < 6000; wait_cycles++) begin
      @(posedge clk);
      if (cl_awvalid == 0 && !m_awvalid && !m_wvalid && dram.outstanding_writes() == 0) break;
    end
    repeat (40) @(posedge clk);
    for (int c = 0; c < CLIENTS; c++) begin
      if (to_send[c].size() != 0 || to_answer[c].size() != 0) begin
        errors++;
        $display("client %0d: %0d bursts unsent, %0d unanswered", c, to_send[c].size(),
                 to_answer[c].size());
      end
    end
  endtask

  initial begin
    int beats_before;
    $display("write arbiter test starts");
    #0.1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;

    phase("light", 5, 100, 100, 2000);
    phase("backpressure", 20, 40, 50, 4000);
    wstall_pct = 30;
    phase("client stalls between bursts", 20, 80, 80, 3000);
    wstall_pct = 0;
    phase("saturated", 100, 70, 90, 3000);
    settle();

    // A data beat every cycle across burst boundaries
    $display("phase back-to-back data");
    request_pct = 100;
    repeat (100) @(posedge clk);
    beats_before = beats_written;
    repeat (1000) @(posedge clk);
    if (beats_written - beats_before < 1000) begin
      errors++;
      $display("only %0d data beats in 1000 cycles", beats_written - beats_before);
    end
    len_max = 0;
    repeat (100) @(posedge clk);
    beats_before = beats_written;
    repeat (500) @(posedge clk);
    if (beats_written - beats_before < 500) begin
      errors++;
      $display("only %0d single-beat bursts in 500 cycles", beats_written - beats_before);
    end
    len_max = 15;
    settle();

    // Illegal requests of every kind from one client while the others run
    for (int owner = 2; owner <= 6; owner += 4) begin
      illegal_owner = owner;
      illegal_pct   = 40;
      $display("phase illegal requests from client %0d", owner);
      phase("illegal, light", 3, 100, 100, 12000);
      wstall_pct = 20;
      phase("illegal, busy", 20, 70, 80, 8000);
      wstall_pct = 0;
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
    $display("local responses %0d, local data beats taken %0d", local_responses, local_beats);

    phase("before reset", 40, 60, 80, 1000);
    $display("reset in mid-traffic");
    request_pct = 100;
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;
    if (illegal_valid) errors++;
    phase("after reset", 40, 80, 80, 3000);
    settle();

    for (int c = 0; c < CLIENTS; c++) $display("client %0d: %0d bursts granted", c, grants[c]);
    dram.check_idle();
    dram.report();
    errors += dram.error_count;
    $display("beats %0d, responses %0d, mismatches %0d", beats_written, responses, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
