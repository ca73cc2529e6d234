// Read arbiter checker
module amv_axi_rd_arb_checker #(
    parameter int CLIENTS = 7,
    parameter int ID_W    = 4,
    parameter int ADDR_W  = 40,
    parameter int LEN_W   = 8,
    parameter int DATA_W  = 256,
    parameter int CHECK_W = 3,
    parameter int OPEN_W  = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       CLIENTS-1:0] cl_arvalid,
    input logic [       CLIENTS-1:0] cl_arready,
    input logic [CLIENTS*ADDR_W-1:0] cl_araddr,
    input logic [ CLIENTS*LEN_W-1:0] cl_arlen,
    input logic [       CLIENTS-1:0] cl_rvalid,
    input logic [        DATA_W-1:0] cl_rdata,
    input logic [               1:0] cl_rresp,
    input logic                      cl_rlast,
    input logic                      illegal_valid,
    input logic [          ID_W-1:0] illegal_client,
    input logic [       CHECK_W-1:0] illegal_check,
    input logic                      m_arvalid,
    input logic                      m_arready,
    input logic [          ID_W-1:0] m_arid,
    input logic [        ADDR_W-1:0] m_araddr,
    input logic [         LEN_W-1:0] m_arlen,
    input logic                      m_rvalid,
    input logic                      m_rready,
    input logic [          ID_W-1:0] m_rid,
    input logic [        DATA_W-1:0] m_rdata,
    input logic [               1:0] m_rresp,
    input logic                      m_rlast,
    input logic [CLIENTS*OPEN_W-1:0] open_q,
    input logic [       CLIENTS-1:0] arb_held_q,
    input logic [ CLIENTS*LEN_W-1:0] held_len_q,
    input logic                      answer_q,
    input logic [          ID_W-1:0] answer_client_q,
    input logic [         LEN_W-1:0] answer_left_q
);

  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int STALL_MAX = 2;
  localparam int GRANT_BOUND = 4;
  localparam int ANSWER_BOUND = 3;
  int unsigned stall;
  logic [CLIENTS-1:0] local_beat;

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS*CHECK_W-1:0] checks;

  // Recompute burst legality per client
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = amv_axi_rules::burst_legal(64'(cl_araddr[c*ADDR_W+:ADDR_W]),
                                            8'(cl_arlen[c*LEN_W+:LEN_W]));
      checks[c*CHECK_W+:CHECK_W] = amv_axi_rules::burst_checks(64'(cl_araddr[c*ADDR_W+:ADDR_W]),
                                                               8'(cl_arlen[c*LEN_W+:LEN_W]));
    end
  end

  // Each client's bursts in grant order, an illegal one marked local, and its open bursts at memory
  bit          local_burst[CLIENTS] [$];
  int unsigned burst_len  [CLIENTS] [$];
  int unsigned beat       [CLIENTS];
  int unsigned open_model [CLIENTS];
  logic        [CLIENTS-1:0] held_q;
  logic        [CLIENTS-1:0] front_local_q;
  logic        [CLIENTS-1:0] held;
  logic        [CLIENTS-1:0] beat_error;
  int unsigned wait_cycles[CLIENTS];
  int unsigned answer_wait[CLIENTS];
  int unsigned issued_model[CLIENTS];
  int unsigned left_model [CLIENTS];

  // A held client is free again in the cycle that its last local beat reaches it
  assign held = held_q & ~(cl_rvalid & {CLIENTS{cl_rlast}} & front_local_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        local_burst[c].delete();
        burst_len[c].delete();
        beat[c] = 0;
        open_model[c] = 0;
        issued_model[c] = 0;
        left_model[c] = 0;
      end
      held_q = '0;
      front_local_q = '0;
      beat_error = '0;
      foreach (wait_cycles[c]) begin
        wait_cycles[c] = 0;
        answer_wait[c] = 0;
      end
    end else begin
      beat_error = '0;

      // Count the waits of the bounds on the state before this edge
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_arvalid[c] && !held[c] && !cl_arready[c] && (cl_arvalid & ~held & ((1 << c) - 1)) == 0 &&
            stall < STALL_MAX) begin
          wait_cycles[c]++;
        end else begin
          wait_cycles[c] = 0;
        end
        if (held_q[c] && open_model[c] == 0 && local_beat == 0 && (held_q & ((1 << c) - 1)) == 0) begin
          answer_wait[c]++;
        end else begin
          answer_wait[c] = 0;
        end
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_rvalid[c]) begin
          if (local_burst[c].size() == 0) begin
            beat_error[c] = 1'b1;
          end else begin
            if (local_burst[c][0] && cl_rresp != RESP_SLVERR) beat_error[c] = 1'b1;
            if (cl_rlast != (beat[c] == burst_len[c][0])) beat_error[c] = 1'b1;
            if (beat[c] == burst_len[c][0]) begin
              void'(local_burst[c].pop_front());
              void'(burst_len[c].pop_front());
              beat[c] = 0;
            end else begin
              beat[c]++;
            end
          end
        end
        if (m_rvalid && m_rready && m_rlast && m_rid == ID_W'(c)) open_model[c]--;
        if (cl_arvalid[c] && cl_arready[c]) begin
          local_burst[c].push_back(!legal[c]);
          burst_len[c].push_back(int'(cl_arlen[c*LEN_W+:LEN_W]));
          if (legal[c]) open_model[c]++;
        end
        held_q[c] = 1'b0;
        for (int n = 0; n < local_burst[c].size(); n++) if (local_burst[c][n]) held_q[c] = 1'b1;
        front_local_q[c] = local_burst[c].size() > 0 && local_burst[c][0];
      end

      // Bursts issued to memory and not yet ended, and the beats still owed to an illegal request
      for (int c = 0; c < CLIENTS; c++) begin
        if (m_arvalid && m_arready && m_arid == ID_W'(c)) issued_model[c]++;
        if (m_rvalid && m_rready && m_rlast && m_rid == ID_W'(c)) issued_model[c]--;
        if (local_beat[c]) left_model[c]--;
        if (cl_arvalid[c] && cl_arready[c] && !legal[c]) left_model[c] = int'(cl_arlen[c*LEN_W+:LEN_W]) + 1;
      end
    end
  end

  // One grant at a time, to the lowest requester that is not held
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_arvalid & cl_arready))
  else $error("%m: two read requests taken in one cycle");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_arvalid[c] && cl_arready[c] |-> (cl_arvalid & ~held & ((1 << c) - 1)) == 0)
    else $error("%m: client %0d granted over a lower client number", c);

    // A client with an illegal request still unanswered is not served
    a_held_refused :
    assert property (@(posedge clk) disable iff (!rst_n) held[c] |-> !cl_arready[c])
    else $error("%m: client %0d granted before its illegal request was answered", c);

    // Beats reach each client in its own grant order, local ones with SLVERR
    a_beat_order :
    assert property (@(posedge clk) disable iff (!rst_n) !beat_error[c])
    else $error("%m: read beat of client %0d out of order, misplaced RLAST or local beat not SLVERR", c);

    // The open-burst counter follows the model
    `include "dv/checkers/amv_arb_open_count.svh"

    // An illegal request is reported in the next cycle with its client and failed checks
    a_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_arvalid[c] && cl_arready[c] && !legal[c] |=> illegal_valid && illegal_client == ID_W'(c) &&
        illegal_check == $past(
        checks[c*CHECK_W+:CHECK_W]
    ))
    else $error("%m: illegal request of client %0d not reported as such", c);

    amv_valid_ready_checker #(
        .WIDTH(ADDR_W + LEN_W)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cl_arvalid[c]),
        .ready(cl_arready[c]),
        .data ({cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W]})
    );
  end

  a_report_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      illegal_valid |-> $past((cl_arvalid & cl_arready & ~legal) != 0))
  else $error("%m: illegal request reported with none taken");

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_rvalid))
  else $error("%m: read data routed to two clients");

  a_issue_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid |-> amv_axi_rules::burst_legal(
      64'(m_araddr), 8'(m_arlen)
  ) && m_arid < CLIENTS)
  else $error("%m: illegal read issued");

  amv_valid_ready_checker #(
      .WIDTH(ID_W + ADDR_W + LEN_W)
  ) u_issue (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_arvalid),
      .ready(m_arready),
      .data ({m_arid, m_araddr, m_arlen})
  );

  for (genvar c = 0; c < CLIENTS; c++) begin : g_route
    // Read beats reach the client of their ID in the next cycle; other beats are local answers
    a_r_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(m_rvalid && m_rready && m_rid == c) |-> cl_rvalid[c])
    else $error("%m: read beat of client %0d misrouted", c);

    a_r_local :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_rvalid[c] && !$past(m_rvalid && m_rready && m_rid == c) |-> front_local_q[c])
    else $error("%m: read beat of client %0d with no source", c);

    // A request with no lower one is granted once the output is free
    a_grant_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && cl_arvalid[c] && !held[c] && (cl_arvalid & ~held & ((1 << c) - 1)) == 0 &&
        (!m_arvalid || m_arready) |-> cl_arready[c])
    else $error("%m: client %0d waits with the output free", c);
  end

  // Reference of the legal request in the output register
  logic              ref_valid;
  logic [  ID_W-1:0] ref_id;
  logic [ADDR_W-1:0] ref_addr;
  logic [ LEN_W-1:0] ref_len;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
    end else if ((cl_arvalid & cl_arready & legal) != 0) begin
      ref_valid <= 1'b1;
    end else if (m_arvalid && m_arready) begin
      ref_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (cl_arvalid[c] && cl_arready[c] && legal[c]) begin
        ref_id <= ID_W'(c);
        ref_addr <= cl_araddr[c*ADDR_W+:ADDR_W];
        ref_len <= cl_arlen[c*LEN_W+:LEN_W];
      end
    end
  end

  // The issued read is the last legal request granted
  a_issue_matches :
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid == ref_valid)
  else $error("%m: issued read valid %0b, expected %0b", m_arvalid, ref_valid);

  a_issue_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid |-> m_arid == ref_id && m_araddr == ref_addr && m_arlen == ref_len)
  else $error("%m: issued read fields differ from the granted request");

  // Beats from memory keep their payload, local beats carry zero data
  logic [CLIENTS-1:0] from_memory;
  logic               past_beat;
  logic [  ID_W-1:0] past_rid;
  logic               past_rready;
  always_ff @(posedge clk) begin
    past_beat <= m_rvalid && m_rready;
    past_rid <= m_rid;
    past_rready <= m_rready;
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) from_memory[c] = past_beat && past_rid == ID_W'(c);
    local_beat = cl_rvalid & ~from_memory;
  end

  a_rdata_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      from_memory != 0 |-> cl_rdata == $past(m_rdata) && cl_rresp == $past(m_rresp) &&
      cl_rlast == $past(m_rlast))
  else $error("%m: read beat payload changed on its way to the client");

  a_r_local_zero :
  assert property (@(posedge clk) disable iff (!rst_n) local_beat != 0 |-> cl_rdata == 0)
  else $error("%m: local read beat with data");

  // Memory beats are refused in exactly the cycles before a local beat
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (local_beat != 0) == !past_rready)
  else $error("%m: m_rready low without a local beat after it, or the reverse");

  // Bounds, counted only while memory takes an address within STALL_MAX cycles as the proof assumes

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= 0;
    else stall <= (m_arvalid && !m_arready) ? stall + 1 : 0;
  end

  // The answer in flight and the held requests, as the proof's invariants tie them to the model.
  // The proof also bounds the open bursts by the 64 that the port guard and the output register
  // hold, which is left out here, because the bound belongs to the guard, not to the arbiter.
  logic [CLIENTS-1:0] answering;
  logic [CLIENTS-1:0] past_answering;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) answering[c] = answer_q && answer_client_q == ID_W'(c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_answering <= '0;
    else past_answering <= answering;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_state
    a_issued_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> open_model[c] == issued_model[c] + (m_arvalid && m_arid == ID_W'(c)) &&
        issued_model[c] <= open_model[c])
    else $error("%m: client %0d has %0d bursts open and %0d issued", c, open_model[c], issued_model[c]);

    a_held_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> arb_held_q[c] == (held_q[c] && !(local_beat[c] && cl_rlast)))
    else $error("%m: held flag of client %0d differs from its unanswered illegal request", c);

    a_local_source :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> local_beat[c] == past_answering[c])
    else $error("%m: local beat of client %0d without the answer behind it, or the reverse", c);

    a_left_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && held_q[c] && !answering[c] && !local_beat[c] |->
        left_model[c] == int'(held_len_q[c*LEN_W+:LEN_W]) + 1)
    else $error("%m: held length of client %0d differs from the beats it is owed", c);

    a_left_answering :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && answering[c] |-> held_q[c] && open_q[c*OPEN_W+:OPEN_W] == 0 &&
        left_model[c] == int'(answer_left_q) + 1 + int'(local_beat[c]))
    else $error("%m: answer to client %0d has %0d beats left, %0d owed", c, answer_left_q, left_model[c]);

    a_left_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && local_beat[c] && !answering[c] |-> left_model[c] == 1)
    else $error("%m: answer to client %0d ended with %0d beats owed", c, left_model[c]);
  end

  a_answer_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && answer_q |-> answer_client_q < CLIENTS && arb_held_q[answer_client_q])
  else $error("%m: an answer is in flight for client %0d, which holds no illegal request", answer_client_q);

  for (genvar c = 0; c < CLIENTS; c++) begin : g_bound
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[c] < GRANT_BOUND)
    else $error("%m: client %0d waited %0d cycles for its grant", c, wait_cycles[c]);

    a_answer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) answer_wait[c] < ANSWER_BOUND)
    else $error("%m: answer to client %0d waited %0d cycles", c, answer_wait[c]);
  end

endmodule
