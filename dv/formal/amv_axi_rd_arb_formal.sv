// Read arbiter proof harness
module amv_axi_rd_arb_formal (
    input logic          clk,
    input logic          rst_n,
    input logic [  2:0]  cl_arvalid,
    input logic [119:0]  cl_araddr,
    input logic [ 23:0]  cl_arlen,
    input logic          m_arready,
    input logic          m_rvalid,
    input logic [  3:0]  m_rid,
    input logic [255:0]  m_rdata,
    input logic [  1:0]  m_rresp,
    input logic          m_rlast
);

  localparam int CLIENTS = 3;
  localparam int ADDR_W = 40;
  localparam int LEN_W = 8;
  localparam int STALL_MAX = 2;
  localparam int GRANT_BOUND = 4;
  localparam int ANSWER_BOUND = 3;
  localparam logic [1:0] SLVERR = 2'd2;

  logic [CLIENTS-1:0] cl_arready;
  logic [CLIENTS-1:0] cl_rvalid;
  logic [255:0] cl_rdata;
  logic [1:0] cl_rresp;
  logic cl_rlast;
  logic illegal_valid;
  logic [3:0] illegal_client;
  logic [2:0] illegal_check;
  logic m_arvalid;
  logic [3:0] m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [LEN_W-1:0] m_arlen;
  logic m_rready;

  amv_axi_rd_arb #(
      .CLIENTS(CLIENTS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cl_arvalid(cl_arvalid),
      .cl_arready(cl_arready),
      .cl_araddr (cl_araddr),
      .cl_arlen  (cl_arlen),
      .cl_rvalid (cl_rvalid),
      .cl_rdata  (cl_rdata),
      .cl_rresp  (cl_rresp),
      .cl_rlast  (cl_rlast),
      .illegal_valid (illegal_valid),
      .illegal_client(illegal_client),
      .illegal_check (illegal_check),
      .m_arvalid (m_arvalid),
      .m_arready (m_arready),
      .m_arid    (m_arid),
      .m_araddr  (m_araddr),
      .m_arlen   (m_arlen),
      .m_rvalid  (m_rvalid),
      .m_rready  (m_rready),
      .m_rid     (m_rid),
      .m_rdata   (m_rdata),
      .m_rresp   (m_rresp),
      .m_rlast   (m_rlast)
  );

  // Failed checks of a burst: bit 0 not aligned, bit 1 over 16 beats, bit 2 across a 4 KB page
  function automatic logic [2:0] burst_checks(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return {{1'b0, addr[11:5]} + {1'b0, len} > 9'd127, len > 8'd15, addr[4:0] != 5'd0};
  endfunction

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS-1:0] taken;
  logic beat_in;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = burst_checks(cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W]) == '0;
    end
    taken = cl_arvalid & cl_arready;
    beat_in = m_rvalid && m_rready;
  end

  // Start in reset
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_START_IN_RESET

  // Keep lengths below 32 and memory data to 8 bits, so that the answer counters and the data
  // path stay small. The upper length bits only widen the same checks and counters, and every
  // data bit has the same path.
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) assume (cl_arlen[c*LEN_W+5+:3] == '0);
    assume (m_rdata[255:8] == '0);
  end

  // Clients hold a request with its fields until it is taken
  logic [CLIENTS-1:0] past_waiting;
  logic [CLIENTS*ADDR_W-1:0] past_araddr;
  logic [CLIENTS*LEN_W-1:0] past_arlen;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_waiting <= cl_arvalid & ~cl_arready;
    past_araddr <= cl_araddr;
    past_arlen <= cl_arlen;
    past_rst_n <= rst_n;
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (past_rst_n && rst_n && past_waiting[c]) begin
        assume (cl_arvalid[c]);
        assume (cl_araddr[c*ADDR_W+:ADDR_W] == past_araddr[c*ADDR_W+:ADDR_W]);
        assume (cl_arlen[c*LEN_W+:LEN_W] == past_arlen[c*LEN_W+:LEN_W]);
      end
    end
  end

  // Open bursts of each client from grant to last beat, and those issued to memory
  logic [6:0] open [CLIENTS];
  logic [6:0] issued [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        open[c] <= '0;
        issued[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        open[c] <= open[c] + 7'(taken[c] && legal[c]) - 7'(beat_in && m_rlast && m_rid == 4'(c));
        issued[c] <= issued[c] + 7'(m_arvalid && m_arready && m_arid == 4'(c)) -
            7'(beat_in && m_rlast && m_rid == 4'(c));
      end
    end
  end

  // A client keeps at most 64 bursts open, 63 in the port guard and one in the output register
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (rst_n && open[c] >= 7'd64) assume (!(cl_arvalid[c] && legal[c]));
    end
  end

  // Memory returns beats of issued bursts only, and holds a beat until it is taken
  logic past_rvalid;
  logic past_rready;
  logic [3:0] past_rid;
  logic [255:0] past_rdata;
  logic [1:0] past_rresp;
  logic past_rlast;
  always_ff @(posedge clk) begin
    past_rvalid <= rst_n && m_rvalid;
    past_rready <= m_rready;
    past_rid <= m_rid;
    past_rdata <= m_rdata;
    past_rresp <= m_rresp;
    past_rlast <= m_rlast;
  end

  always_comb begin
    if (rst_n && m_rvalid) assume (m_rid < CLIENTS && issued[m_rid[1:0]] != 0);
    if (rst_n && past_rst_n && past_rvalid && !past_rready) begin
      assume (m_rvalid && m_rid == past_rid && m_rdata == past_rdata && m_rresp == past_rresp &&
              m_rlast == past_rlast);
    end
  end

`ifdef PROGRESS
  // Memory takes an address within STALL_MAX cycles
  logic [1:0] stall;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= '0;
    else if (m_arvalid && !m_arready) stall <= stall + 1'b1;
    else stall <= '0;
  end

  always_comb begin
    if (stall >= STALL_MAX) assume (m_arready);
  end
`endif

  // Reference of the legal request in the output register
  logic ref_valid;
  logic [3:0] ref_id;
  logic [ADDR_W-1:0] ref_addr;
  logic [LEN_W-1:0] ref_len;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
    end else if ((taken & legal) != '0) begin
      ref_valid <= 1'b1;
    end else if (m_arvalid && m_arready) begin
      ref_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c] && legal[c]) begin
        ref_id <= 4'(c);
        ref_addr <= cl_araddr[c*ADDR_W+:ADDR_W];
        ref_len <= cl_arlen[c*LEN_W+:LEN_W];
      end
    end
  end

  // Illegal requests still to answer, the beats they are owed, and the report due
  logic [CLIENTS-1:0] pending;
  logic [5:0] left [CLIENTS];
  logic report_due;
  logic [3:0] report_client;
  logic [2:0] report_check;
  logic [CLIENTS-1:0] from_memory;
  logic [CLIENTS-1:0] local_beat;
  logic [CLIENTS-1:0] held;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      from_memory[c] = past_rvalid && past_rready && past_rid == 4'(c);
    end
    local_beat = cl_rvalid & ~from_memory;

    // A client is free again in the cycle that its last local beat reaches it
    held = pending & ~(local_beat & {CLIENTS{cl_rlast}});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      report_due <= 1'b0;
      report_client <= '0;
      report_check <= '0;
      for (int c = 0; c < CLIENTS; c++) left[c] <= '0;
    end else begin
      report_due <= (taken & ~legal) != '0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (local_beat[c]) left[c] <= left[c] - 1'b1;
        if (local_beat[c] && cl_rlast) pending[c] <= 1'b0;
        if (taken[c] && !legal[c]) begin
          pending[c] <= 1'b1;
          left[c] <= {1'b0, cl_arlen[c*LEN_W+:5]} + 1'b1;
          report_client <= 4'(c);
          report_check <= burst_checks(cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W]);
        end
      end
    end
  end

  // The client of a local answer in flight, for the strengthening invariants of the answer task
  logic [CLIENTS-1:0] answering;
  logic [CLIENTS-1:0] past_answering;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) answering[c] = dut.answer_q && dut.answer_client_q == 4'(c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_answering <= '0;
    else past_answering <= answering;
  end

  // Count the cycles a request waits with no lower client asking, and the cycles an answer due
  // waits with no lower client owed one and no local beat sent to any client
  logic [2:0] wait_cycles [CLIENTS];
  logic [2:0] answer_wait [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        wait_cycles[c] <= '0;
        answer_wait[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_arvalid[c] && !held[c] && !cl_arready[c] &&
            (cl_arvalid & ~held & CLIENTS'((1 << c) - 1)) == '0) begin
          wait_cycles[c] <= wait_cycles[c] + 1'b1;
        end else begin
          wait_cycles[c] <= '0;
        end
        if (pending[c] && open[c] == 0 && local_beat == '0 && (pending & CLIENTS'((1 << c) - 1)) == '0) begin
          answer_wait[c] <= answer_wait[c] + 1'b1;
        end else begin
          answer_wait[c] <= '0;
        end
      end
    end
  end

  // Strengthening invariants of the induction, on the arbiter's own state
`ifdef INVARIANTS
  for (genvar c = 0; c < CLIENTS; c++) begin : g_invariant
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_open_kept : assert (dut.open_q[c*7+:7] == open[c]);
        p_issued_kept : assert (open[c] == issued[c] + 7'(m_arvalid && m_arid == 4'(c)) &&
                                issued[c] <= open[c] && open[c] <= 7'd64);
        p_held_kept : assert (dut.held_q[c] == held[c]);
        p_local_source : assert (local_beat[c] == past_answering[c]);
        p_left_waiting : assert (!pending[c] || answering[c] || local_beat[c] ||
                                 9'(left[c]) == 9'(dut.held_len_q[c*LEN_W+:LEN_W]) + 9'd1);
        p_left_answering : assert (!answering[c] || (pending[c] && dut.open_q[c*7+:7] == '0 &&
                                   9'(left[c]) == 9'(dut.answer_left_q) + 9'd1 + 9'(local_beat[c])));
        p_left_last : assert (!local_beat[c] || answering[c] || left[c] == 6'd1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_answer_owner : assert (!dut.answer_q || (dut.answer_client_q < CLIENTS &&
                                                 dut.held_q[dut.answer_client_q[1:0]]));
    end
  end
`endif

  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
`ifdef PROGRESS
        p_grant_bound : assert (wait_cycles[c] < GRANT_BOUND);
        p_answer_bound : assert (answer_wait[c] < ANSWER_BOUND);
`elsif ANSWER
        p_r_route : assert (!from_memory[c] || cl_rvalid[c]);
        p_r_local : assert (!local_beat[c] || (pending[c] && open[c] == 0 && cl_rdata == '0 &&
                                                cl_rresp == SLVERR && cl_rlast == (left[c] == 6'd1)));
`else
        p_held_refused : assert (!held[c] || !cl_arready[c]);
`endif
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
`ifdef PROGRESS
`elsif ANSWER
      p_one_reader : assert ((cl_rvalid & (cl_rvalid - 1'b1)) == '0);
      p_rdata_route : assert (from_memory == '0 || (cl_rdata == past_rdata && cl_rresp == past_rresp &&
                                                    cl_rlast == past_rlast));
      p_rready : assert ((local_beat != '0) == !past_rready);
`else
      p_one_grant : assert ((taken & (taken - 1'b1)) == '0);
      p_issue_matches : assert (m_arvalid == ref_valid);
      p_issue_fields : assert (!m_arvalid || (m_arid == ref_id && m_araddr == ref_addr && m_arlen == ref_len));
      p_issue_legal : assert (!m_arvalid || (burst_checks(m_araddr, m_arlen) == '0 && m_arid < CLIENTS));
      p_report : assert (illegal_valid == report_due && (!illegal_valid ||
                         (illegal_client == report_client && illegal_check == report_check)));
`endif
    end
  end

endmodule
