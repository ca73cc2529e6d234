// Write arbiter checker
module amv_axi_wr_arb_checker #(
    parameter int CLIENTS = 7,
    parameter int ID_W    = 4,
    parameter int ADDR_W  = 40,
    parameter int LEN_W   = 8,
    parameter int DATA_W  = 256,
    parameter int STRB_W  = 32,
    parameter int CHECK_W = 3,
    parameter int OPEN_W  = 7,
    parameter int ORDER_DEPTH = 4,
    parameter int ORDER_ADDR_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       CLIENTS-1:0] cl_awvalid,
    input logic [       CLIENTS-1:0] cl_awready,
    input logic [CLIENTS*ADDR_W-1:0] cl_awaddr,
    input logic [ CLIENTS*LEN_W-1:0] cl_awlen,
    input logic [       CLIENTS-1:0] cl_wvalid,
    input logic [       CLIENTS-1:0] cl_wready,
    input logic [       CLIENTS-1:0] cl_bvalid,
    input logic [               1:0] cl_bresp,
    input logic                      illegal_valid,
    input logic [          ID_W-1:0] illegal_client,
    input logic [       CHECK_W-1:0] illegal_check,
    input logic                      m_awvalid,
    input logic                      m_awready,
    input logic [          ID_W-1:0] m_awid,
    input logic [        ADDR_W-1:0] m_awaddr,
    input logic [         LEN_W-1:0] m_awlen,
    input logic                      m_wvalid,
    input logic                      m_wready,
    input logic [        DATA_W-1:0] m_wdata,
    input logic [        STRB_W-1:0] m_wstrb,
    input logic                      m_wlast,
    input logic                      m_bvalid,
    input logic                      m_bready,
    input logic [          ID_W-1:0] m_bid,
    input logic [               1:0] m_bresp,
    input logic [CLIENTS*OPEN_W-1:0] open_q,
    input logic                      run,
    input logic                      order_in_ready,
    input logic                      order_valid,
    input logic                      head_local,
    input logic [         LEN_W-1:0] head_len,
    input logic [         LEN_W-1:0] beat,
    input logic                      answer_q,
    input logic [          ID_W-1:0] answer_client_q,
    input logic [       CLIENTS-1:0] arb_held_q,
    input logic [       CLIENTS-1:0] held_data_q,
    input logic                      aw_take,
    input logic                      grant_illegal,
    input logic [          ID_W-1:0] grant_id,
    input logic [         LEN_W-1:0] grant_len,
    input logic                      order_pop,
    input logic [    ORDER_ADDR_W:0] order_level
);

  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int STALL_MAX = 2;
  localparam int GRANT_BOUND = 64;
  localparam int ANSWER_BOUND = 4;

  // Responses from memory of the cycle before, and the stalls of the memory side
  logic [CLIENTS-1:0] from_memory;
  logic [CLIENTS-1:0] local_b;
  logic               past_response;
  logic [  ID_W-1:0] past_bid;
  logic               past_bready;
  int unsigned        aw_stall;
  int unsigned        w_stall;
  always_ff @(posedge clk) begin
    past_response <= m_bvalid && m_bready;
    past_bid <= m_bid;
    past_bready <= m_bready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall <= 0;
      w_stall <= 0;
    end else begin
      aw_stall <= (m_awvalid && !m_awready) ? aw_stall + 1 : 0;
      w_stall <= (m_wvalid && !m_wready) ? w_stall + 1 : 0;
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) from_memory[c] = past_response && past_bid == ID_W'(c);
    local_b = cl_bvalid & ~from_memory;
  end

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS*CHECK_W-1:0] checks;

  // Recompute burst legality per client
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = amv_axi_rules::burst_legal(64'(cl_awaddr[c*ADDR_W+:ADDR_W]),
                                            8'(cl_awlen[c*LEN_W+:LEN_W]));
      checks[c*CHECK_W+:CHECK_W] = amv_axi_rules::burst_checks(64'(cl_awaddr[c*ADDR_W+:ADDR_W]),
                                                               8'(cl_awlen[c*LEN_W+:LEN_W]));
    end
  end

  // Each client's bursts in grant order for the responses: an illegal one is marked local, and its
  // data count is kept so that its response can be checked to follow its last beat
  bit                        local_burst [CLIENTS] [$];
  int                        data_left   [CLIENTS] [$];
  int unsigned               open_model  [CLIENTS];
  logic        [CLIENTS-1:0] held_q;
  logic        [CLIENTS-1:0] front_local_q;
  logic        [CLIENTS-1:0] held;
  logic        [CLIENTS-1:0] response_error;
  logic        [CLIENTS-1:0] owes;
  logic        [CLIENTS-1:0] data_in;
  int unsigned               wait_cycles [CLIENTS];
  int unsigned               answer_wait [CLIENTS];

  // A held client is free again in the cycle that its local response reaches it
  assign held = held_q & ~(cl_bvalid & front_local_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        local_burst[c].delete();
        data_left[c].delete();
        open_model[c] = 0;
      end
      held_q = '0;
      front_local_q = '0;
      response_error = '0;
      foreach (wait_cycles[c]) begin
        wait_cycles[c] = 0;
        answer_wait[c] = 0;
      end
    end else begin
      response_error = '0;

      // Count the waits of the bounds on the state before this edge. A grant is counted only while
      // memory and clients keep the rules the proof assumes: memory takes an address or a beat
      // within STALL_MAX cycles, and a client owing data presents it.
      for (int c = 0; c < CLIENTS; c++) begin
        owes[c] = 1'b0;
        data_in[c] = 1'b0;
        for (int n = 0; n < data_left[c].size(); n++) begin
          if (data_left[c][n] > 0) owes[c] = 1'b1;
          if (local_burst[c][n] && data_left[c][n] == 0) data_in[c] = 1'b1;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_awvalid[c] && !held[c] && !cl_awready[c] && (cl_awvalid & ~held & ((1 << c) - 1)) == 0 &&
            (owes & ~cl_wvalid) == 0 && aw_stall < STALL_MAX && w_stall < STALL_MAX) begin
          wait_cycles[c]++;
        end else begin
          wait_cycles[c] = 0;
        end
        if (held_q[c] && data_in[c] && open_model[c] == 0 && !local_b[c] && (held_q & ((1 << c) - 1)) == 0) begin
          answer_wait[c]++;
        end else begin
          answer_wait[c] = 0;
        end
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_bvalid[c]) begin
          if (local_burst[c].size() == 0) begin
            response_error[c] = 1'b1;
          end else begin
            if (local_burst[c][0] && (cl_bresp != RESP_SLVERR || data_left[c][0] != 0)) begin
              response_error[c] = 1'b1;
            end
            void'(local_burst[c].pop_front());
            void'(data_left[c].pop_front());
          end
        end
        // Count the data beats of each burst down in grant order
        if (cl_wvalid[c] && cl_wready[c]) begin
          for (int n = 0; n < data_left[c].size(); n++) begin
            if (data_left[c][n] > 0) begin
              data_left[c][n]--;
              break;
            end
          end
        end
        if (m_bvalid && m_bready && m_bid == ID_W'(c)) open_model[c]--;
        if (cl_awvalid[c] && cl_awready[c]) begin
          local_burst[c].push_back(!legal[c]);
          data_left[c].push_back(int'(cl_awlen[c*LEN_W+:LEN_W]) + 1);
          if (legal[c]) open_model[c]++;
        end
        held_q[c] = 1'b0;
        for (int n = 0; n < local_burst[c].size(); n++) if (local_burst[c][n]) held_q[c] = 1'b1;
        front_local_q[c] = local_burst[c].size() > 0 && local_burst[c][0];
      end
    end
  end

  // Cycles until the shown head of a full order queue leaves: one a beat for a local burst, and
  // up to three for a legal one, behind a write stall
  int unsigned head_left;
  always_comb begin
    head_left = int'(head_len) - int'(beat) + 1;
    if (!head_local) head_left = 3 * head_left - (m_wvalid ? w_stall : 0);
  end

  // One grant at a time, to the lowest requester that is not held
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_awvalid & cl_awready))
  else $error("%m: two write requests taken in one cycle");

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_wready))
  else $error("%m: write data open to two clients");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_bvalid))
  else $error("%m: write response routed to two clients");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_awvalid[c] && cl_awready[c] |-> (cl_awvalid & ~held & ((1 << c) - 1)) == 0)
    else $error("%m: client %0d granted over a lower client number", c);

    // A client with an illegal request still unanswered is not served
    a_held_refused :
    assert property (@(posedge clk) disable iff (!rst_n) held[c] |-> !cl_awready[c])
    else $error("%m: client %0d granted before its illegal request was answered", c);

    // Responses reach each client in its own grant order; a local one is SLVERR after the last beat
    a_response_order :
    assert property (@(posedge clk) disable iff (!rst_n) !response_error[c])
    else $error("%m: response of client %0d out of order, or local response early or not SLVERR", c);

    // The open-burst counter follows the model
    `include "dv/checkers/amv_arb_open_count.svh"

    // An illegal request is reported in the next cycle with its client and failed checks
    a_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_awvalid[c] && cl_awready[c] && !legal[c] |=> illegal_valid && illegal_client == ID_W'(c) &&
        illegal_check == $past(
        checks[c*CHECK_W+:CHECK_W]
    ))
    else $error("%m: illegal request of client %0d not reported as such", c);

    amv_valid_ready_checker #(
        .WIDTH(ADDR_W + LEN_W)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cl_awvalid[c]),
        .ready(cl_awready[c]),
        .data ({cl_awaddr[c*ADDR_W+:ADDR_W], cl_awlen[c*LEN_W+:LEN_W]})
    );
  end

  a_report_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      illegal_valid |-> $past((cl_awvalid & cl_awready & ~legal) != 0))
  else $error("%m: illegal request reported with none taken");

  a_issue_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_awvalid |-> amv_axi_rules::burst_legal(
      64'(m_awaddr), 8'(m_awlen)
  ) && m_awid < CLIENTS)
  else $error("%m: illegal write issued");

  amv_valid_ready_checker #(
      .WIDTH(ID_W + ADDR_W + LEN_W)
  ) u_issue (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_awvalid),
      .ready(m_awready),
      .data ({m_awid, m_awaddr, m_awlen})
  );

  amv_valid_ready_checker #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wvalid),
      .ready(m_wready),
      .data ({m_wdata, m_wstrb, m_wlast})
  );

  // Granted bursts in order, read once by the client data and once by the port data
  int unsigned client_id [$];
  int unsigned client_len[$];
  int unsigned port_len  [$];
  bit          client_local[$];
  int unsigned client_beat;
  int unsigned port_beat;
  logic        order_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_id.delete();
      client_len.delete();
      client_local.delete();
      port_len.delete();
      client_beat = 0;
      port_beat = 0;
      order_error = 1'b0;
    end else begin
      order_error = 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_wvalid[c] && cl_wready[c]) begin
          if (client_id.size() == 0 || client_id[0] != c) begin
            order_error = 1'b1;
          end else if (client_beat == client_len[0]) begin
            void'(client_id.pop_front());
            void'(client_len.pop_front());
            void'(client_local.pop_front());
            client_beat = 0;
          end else begin
            client_beat++;
          end
        end
      end
      if (m_wvalid && m_wready) begin
        if (port_len.size() == 0 || m_wlast != (port_beat == port_len[0])) order_error = 1'b1;
        if (m_wlast) begin
          if (port_len.size() != 0) void'(port_len.pop_front());
          port_beat = 0;
        end else begin
          port_beat++;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_awvalid[c] && cl_awready[c]) begin
          client_id.push_back(c);
          client_len.push_back(int'(cl_awlen[c*LEN_W+:LEN_W]));
          client_local.push_back(!legal[c]);
          // Data of an illegal burst is taken and never reaches the port
          if (legal[c]) port_len.push_back(int'(cl_awlen[c*LEN_W+:LEN_W]));
        end
      end
    end
  end

  // Data of one burst at a time, in address order, with WLAST on its last beat
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("%m: write data out of address order or WLAST misplaced");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_route
    // Responses reach the client of their ID in the next cycle; other responses are local answers
    a_b_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(m_bvalid && m_bready && m_bid == c) |-> cl_bvalid[c])
    else $error("%m: write response of client %0d misrouted", c);

    a_b_local :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_bvalid[c] && !$past(m_bvalid && m_bready && m_bid == c) |-> front_local_q[c])
    else $error("%m: write response of client %0d with no source", c);

    // A request with no lower one is granted once the output and the order queue are free
    a_grant_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && cl_awvalid[c] && !held[c] && (cl_awvalid & ~held & ((1 << c) - 1)) == 0 &&
        (!m_awvalid || m_awready) && client_id.size() < 4 |-> cl_awready[c])
    else $error("%m: client %0d waits with the output free", c);
  end

  // Reference of the legal request in the address register
  logic              ref_valid;
  logic [  ID_W-1:0] ref_id;
  logic [ADDR_W-1:0] ref_addr;
  logic [ LEN_W-1:0] ref_len;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
    end else if ((cl_awvalid & cl_awready & legal) != 0) begin
      ref_valid <= 1'b1;
    end else if (m_awvalid && m_awready) begin
      ref_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (cl_awvalid[c] && cl_awready[c] && legal[c]) begin
        ref_id <= ID_W'(c);
        ref_addr <= cl_awaddr[c*ADDR_W+:ADDR_W];
        ref_len <= cl_awlen[c*LEN_W+:LEN_W];
      end
    end
  end

  // Addresses leave in the grant order of legal bursts
  a_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid == ref_valid && (!m_awvalid || (m_awid == ref_id && m_awaddr == ref_addr && m_awlen == ref_len)))
  else $error("%m: issued write address differs from the last legal grant");

  // Responses from memory keep their code, and memory is refused exactly before a local answer
  a_bresp_route :
  assert property (@(posedge clk) disable iff (!rst_n) from_memory != 0 |-> cl_bresp == $past(m_bresp))
  else $error("%m: write response code changed on its way to the client");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (local_b != 0) == !past_bready)
  else $error("%m: m_bready low without a local answer after it, or the reverse");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_bound
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[c] < GRANT_BOUND)
    else $error("%m: client %0d waited %0d cycles for its grant", c, wait_cycles[c]);

    a_answer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) answer_wait[c] < ANSWER_BOUND)
    else $error("%m: answer to client %0d waited %0d cycles", c, answer_wait[c]);

    // The proof's invariants behind the bounds. The waiting time left is checked only while the
    // order queue shows its head, since the queue hides the head's length until then.
    a_wait_left :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_cycles[c] != 0 && run && !order_in_ready && order_valid |-> wait_cycles[c] + head_left < GRANT_BOUND)
    else $error("%m: client %0d waited %0d cycles with %0d more to come", c, wait_cycles[c], head_left);

    a_answer_left :
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_wait[c] <= 2 && (answer_wait[c] == 0 || (answer_q && answer_client_q == ID_W'(c)) || local_b[c]) &&
        (answer_wait[c] < 2 || local_b[c]))
    else $error("%m: answer to client %0d neither started nor sent after %0d cycles", c, answer_wait[c]);
  end

  // Model of the proof's invariants. Every granted burst in grant order until its client data
  // is in, the words of the order queue as its ports show them, and the legal bursts from the
  // grant until both their address and their last beat have left the port.
  typedef struct packed {
    logic             local_burst;
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
  } order_word_t;

  order_word_t granted[$];
  order_word_t order_words[$];
  order_word_t legal_bursts[$];
  int unsigned grant_beat;
  int unsigned port_beat_model;
  int unsigned aw_ahead;
  int unsigned w_ahead;
  int unsigned order_hidden;
  int unsigned open_count [CLIENTS];
  int unsigned answerable [CLIENTS];
  int unsigned queued     [CLIENTS];
  int unsigned local_queued[CLIENTS];
  logic [CLIENTS-1:0] pending;
  logic [CLIENTS-1:0] local_data_in;
  logic [CLIENTS-1:0] owes_data;
  logic [CLIENTS-1:0] local_not_last;

  // Summaries of the model after each edge, read by the assertions at the next one
  int unsigned level_model;
  int unsigned legal_in_queue;
  int unsigned first_gap;
  int          w_gap;
  logic        head_legal;
  int unsigned head_len_model;
  logic        port_beat_ok;
  logic        words_error;
  logic        legal_len_error;
  logic        head_ref_error;
  logic        ref_ids_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted.delete();
      order_words.delete();
      legal_bursts.delete();
      grant_beat = 0;
      port_beat_model = 0;
      aw_ahead = 0;
      w_ahead = 0;
      order_hidden = 0;
      pending = '0;
      local_data_in = '0;
      foreach (open_count[c]) begin
        open_count[c] = 0;
        answerable[c] = 0;
      end
    end else begin
      logic b_open;
      logic client_last;
      b_open = aw_ahead != 0 && w_ahead != 0;
      client_last = granted.size() != 0 && grant_beat == granted[0].len;
      order_hidden = (granted.size() != 0 && !order_valid) ? order_hidden + 1 : 0;

      // Responses from memory, and the legal burst whose address and data have both left
      if (m_bvalid && m_bready && m_bid < CLIENTS) begin
        open_count[m_bid]--;
        answerable[m_bid]--;
      end
      if (b_open) begin
        if (legal_bursts[0].id < CLIENTS) answerable[legal_bursts[0].id]++;
        void'(legal_bursts.pop_front());
        aw_ahead--;
        w_ahead--;
      end
      if (m_awvalid && m_awready) aw_ahead++;
      if (m_wvalid && m_wready && m_wlast) w_ahead++;
      if (m_wvalid && m_wready) port_beat_model = m_wlast ? 0 : port_beat_model + 1;

      // Client data, and the local answers
      for (int c = 0; c < CLIENTS; c++) if (local_b[c]) begin
        pending[c] = 1'b0;
        local_data_in[c] = 1'b0;
      end
      if ((cl_wvalid & cl_wready) != 0 && granted.size() != 0) begin
        if (client_last) begin
          if (granted[0].local_burst && granted[0].id < CLIENTS) local_data_in[granted[0].id] = 1'b1;
          void'(granted.pop_front());
          grant_beat = 0;
        end else begin
          grant_beat++;
        end
      end

      // Grants, as the clients see them and as the order queue takes them
      if (order_valid && order_pop && order_words.size() != 0) void'(order_words.pop_front());
      if (aw_take) begin
        order_words.push_back('{grant_illegal, grant_id, grant_len});
        if (!grant_illegal) legal_bursts.push_back('{1'b0, grant_id, grant_len});
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_awvalid[c] && cl_awready[c]) begin
          granted.push_back('{!legal[c], ID_W'(c), cl_awlen[c*LEN_W+:LEN_W]});
          if (legal[c]) open_count[c]++;
          else pending[c] = 1'b1;
        end
      end
    end

    // Summaries
    level_model = granted.size();
    legal_in_queue = 0;
    foreach (granted[n]) if (!granted[n].local_burst) legal_in_queue++;
    first_gap = legal_bursts.size() - legal_in_queue;
    w_gap = int'(legal_bursts.size()) - int'(w_ahead) - int'(legal_in_queue);
    head_legal = granted.size() != 0 && !granted[0].local_burst;
    head_len_model = granted.size() != 0 ? granted[0].len : 0;
    port_beat_ok = w_ahead >= legal_bursts.size() || port_beat_model <= legal_bursts[w_ahead].len;
    words_error = order_words.size() != granted.size();
    legal_len_error = 1'b0;
    foreach (order_words[n]) begin
      if (n < granted.size() && order_words[n] != granted[n]) words_error = 1'b1;
      if (order_words[n].id >= CLIENTS) words_error = 1'b1;
      if (!order_words[n].local_burst && order_words[n].len > 15) legal_len_error = 1'b1;
    end
    head_ref_error = legal_bursts.size() < legal_in_queue;
    for (int n = 0, k = first_gap; n < granted.size() && !head_ref_error; n++) begin
      if (!granted[n].local_burst) begin
        if (legal_bursts[k].id != granted[n].id || legal_bursts[k].len != granted[n].len) head_ref_error = 1'b1;
        k++;
      end
    end
    ref_ids_error = legal_bursts.size() != 0 && legal_bursts[0].id >= CLIENTS;
    owes_data = '0;
    local_not_last = '0;
    foreach (queued[c]) begin
      queued[c] = 0;
      local_queued[c] = 0;
    end
    foreach (legal_bursts[n]) if (legal_bursts[n].id < CLIENTS) queued[legal_bursts[n].id]++;
    foreach (granted[n]) begin
      owes_data[granted[n].id] = 1'b1;
      if (granted[n].local_burst) local_queued[granted[n].id]++;
      for (int later = n + 1; later < granted.size(); later++) begin
        if (granted[n].local_burst && granted[later].id == granted[n].id) local_not_last[granted[n].id] = 1'b1;
      end
    end
  end

  logic [CLIENTS-1:0] answering;
  logic [CLIENTS-1:0] past_answering;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) answering[c] = answer_q && answer_client_q == ID_W'(c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_answering <= '0;
    else past_answering <= answering;
  end

  // The order queue holds the granted bursts whose data is not yet in
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> int'(order_level) == level_model && level_model <= ORDER_DEPTH &&
      (!order_valid || level_model != 0) && order_hidden <= 2 &&
      (!order_in_ready || level_model != ORDER_DEPTH))
  else $error("%m: order queue level %0d with %0d granted bursts still owing data", order_level, level_model);

  a_fifo_words :
  assert property (@(posedge clk) disable iff (!rst_n) !words_error)
  else $error("%m: the order queue's words differ from the granted bursts");

  a_beat_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> int'(beat) == grant_beat && (level_model != 0 || grant_beat == 0) &&
      (level_model == 0 || grant_beat <= head_len_model))
  else $error("%m: beat count %0d, %0d beats of the head burst taken", beat, grant_beat);

  a_legal_len :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_len_error)
  else $error("%m: a legal burst in the order queue is longer than 16 beats");

  // The legal bursts in the order queue follow those on the port
  a_aw_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> legal_bursts.size() - aw_ahead == int'(m_awvalid))
  else $error("%m: %0d legal bursts wait for their address", legal_bursts.size() - aw_ahead);

  a_w_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> w_gap == int'(m_wvalid && m_wlast) && port_beat_ok)
  else $error("%m: %0d legal bursts have their data in but not out", w_gap);

  a_head_ref :
  assert property (@(posedge clk) disable iff (!rst_n) !head_ref_error)
  else $error("%m: the legal bursts in the order queue differ from those still to leave the port");

  a_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && m_wvalid && !m_wlast |->
      head_legal && first_gap == w_ahead && grant_beat == port_beat_model + 1)
  else $error("%m: a port beat that is not the last is not of the head burst");

  a_beat_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !m_wvalid |->
      (head_legal ? first_gap == w_ahead && port_beat_model == grant_beat : port_beat_model == 0))
  else $error("%m: port beat count %0d differs from the client beat count %0d", port_beat_model, grant_beat);

  a_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && m_wvalid && m_wlast && head_legal |-> grant_beat == 0)
  else $error("%m: a last port beat waits while the next legal burst has data taken");

  a_b_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> aw_ahead <= legal_bursts.size() && w_ahead <= legal_bursts.size() &&
      (aw_ahead <= 1 || w_ahead <= 1))
  else $error("%m: address or data left the port for a burst not granted");

  // Legal bursts owing their address or data, and granted bursts owing client data, stay within
  // the order queue, the address and data registers, and one cycle of lag behind the port
  a_ref_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> legal_bursts.size() <= ORDER_DEPTH + 3 && level_model <= ORDER_DEPTH)
  else $error("%m: %0d legal bursts still to leave the port", legal_bursts.size());

  a_ref_ids :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_ids_error)
  else $error("%m: a legal burst was queued for no client");

  // The proof also bounds the open bursts by the 64 that the port guard and the address register
  // hold, which is left out here, because the bound belongs to the guard, not to the arbiter
  for (genvar c = 0; c < CLIENTS; c++) begin : g_state
    a_open_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> int'(open_q[c*OPEN_W+:OPEN_W]) == open_count[c] &&
        open_count[c] == answerable[c] + queued[c] && answerable[c] <= open_count[c] &&
        queued[c] <= open_count[c])
    else $error("%m: client %0d has %0d bursts open, %0d answerable and %0d queued", c,
                open_count[c], answerable[c], queued[c]);

    a_held_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> arb_held_q[c] == (pending[c] && !local_b[c]))
    else $error("%m: held flag of client %0d differs from its unanswered illegal request", c);

    a_data_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> held_data_q[c] == (local_data_in[c] && !answering[c] && !local_b[c]) &&
        (!local_data_in[c] || pending[c]))
    else $error("%m: data flag of client %0d differs from the data of its illegal request", c);

    a_local_source :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> local_b[c] == past_answering[c])
    else $error("%m: local response of client %0d without the answer behind it, or the reverse", c);

    a_answer_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && answering[c] |-> pending[c] && local_data_in[c] && open_count[c] == 0)
    else $error("%m: answer to client %0d started before its data was in or its bursts returned", c);

    a_pending_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && pending[c] |-> local_data_in[c] || owes_data[c])
    else $error("%m: illegal request of client %0d neither answered, owing data nor with its data in", c);

    a_local_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> local_queued[c] == int'(pending[c] && !local_data_in[c]))
    else $error("%m: client %0d has %0d illegal bursts in the order queue", c, local_queued[c]);

    a_answered_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && pending[c] && local_data_in[c] |-> !owes_data[c])
    else $error("%m: client %0d was granted while its illegal request waits for its answer", c);

    a_local_last :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> !local_not_last[c])
    else $error("%m: client %0d was granted behind its illegal burst", c);
  end

  a_answer_owner :
  assert property (@(posedge clk) disable iff (!rst_n) answer_q |-> answer_client_q < CLIENTS)
  else $error("%m: an answer is in flight for client %0d", answer_client_q);

  // The memory side stalls only a valid channel, and the order queue has room exactly below its
  // depth once running
  a_stall_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (aw_stall == 0 || m_awvalid) && (w_stall == 0 || m_wvalid))
  else $error("%m: a stall counted on a channel that is not valid");

  a_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (run ? order_in_ready == (order_level != ORDER_DEPTH) : order_level == 0))
  else $error("%m: order queue room %0b at level %0d", order_in_ready, order_level);

endmodule
