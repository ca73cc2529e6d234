// Write arbiter proof harness
module amv_axi_wr_arb_formal (
    input logic          clk,
    input logic          rst_n,
    input logic [  1:0]  cl_awvalid,
    input logic [ 79:0]  cl_awaddr,
    input logic [ 15:0]  cl_awlen,
    input logic [  1:0]  cl_wvalid,
    input logic [511:0]  cl_wdata,
    input logic [ 63:0]  cl_wstrb,
    input logic          m_awready,
    input logic          m_wready,
    input logic          m_bvalid,
    input logic [  3:0]  m_bid,
    input logic [  1:0]  m_bresp
);

  localparam int CLIENTS = 2;
  localparam int ADDR_W = 40;
  localparam int LEN_W = 8;
  localparam int DATA_W = 256;
  localparam int STALL_MAX = 2;
  localparam int GRANT_BOUND = 64;
  localparam int ANSWER_BOUND = 4;
  localparam int REF_DEPTH = 8;
  localparam logic [1:0] SLVERR = 2'd2;

  logic [CLIENTS-1:0] cl_awready;
  logic [CLIENTS-1:0] cl_wready;
  logic [CLIENTS-1:0] cl_bvalid;
  logic [1:0] cl_bresp;
  logic illegal_valid;
  logic [3:0] illegal_client;
  logic [2:0] illegal_check;
  logic m_awvalid;
  logic [3:0] m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [LEN_W-1:0] m_awlen;
  logic m_wvalid;
  logic [DATA_W-1:0] m_wdata;
  logic [31:0] m_wstrb;
  logic m_wlast;
  logic m_bready;

  amv_axi_wr_arb #(
      .CLIENTS     (CLIENTS),
      .ORDER_DEPTH (2),
      .ORDER_ADDR_W(1)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cl_awvalid(cl_awvalid),
      .cl_awready(cl_awready),
      .cl_awaddr (cl_awaddr),
      .cl_awlen  (cl_awlen),
      .cl_wvalid (cl_wvalid),
      .cl_wready (cl_wready),
      .cl_wdata  (cl_wdata),
      .cl_wstrb  (cl_wstrb),
      .cl_bvalid (cl_bvalid),
      .cl_bresp  (cl_bresp),
      .illegal_valid (illegal_valid),
      .illegal_client(illegal_client),
      .illegal_check (illegal_check),
      .m_awvalid (m_awvalid),
      .m_awready (m_awready),
      .m_awid    (m_awid),
      .m_awaddr  (m_awaddr),
      .m_awlen   (m_awlen),
      .m_wvalid  (m_wvalid),
      .m_wready  (m_wready),
      .m_wdata   (m_wdata),
      .m_wstrb   (m_wstrb),
      .m_wlast   (m_wlast),
      .m_bvalid  (m_bvalid),
      .m_bready  (m_bready),
      .m_bid     (m_bid),
      .m_bresp   (m_bresp)
  );

  // Failed checks of a burst: bit 0 not aligned, bit 1 over 16 beats, bit 2 across a 4 KB page
  function automatic logic [2:0] burst_checks(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return {{1'b0, addr[11:5]} + {1'b0, len} > 9'd127, len > 8'd15, addr[4:0] != 5'd0};
  endfunction

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS-1:0] taken;
  logic [CLIENTS-1:0] beat_taken;
  logic response_in;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = burst_checks(cl_awaddr[c*ADDR_W+:ADDR_W], cl_awlen[c*LEN_W+:LEN_W]) == '0;
    end
    taken = cl_awvalid & cl_awready;
    beat_taken = cl_wvalid & cl_wready;
    response_in = m_bvalid && m_bready;
  end

  // Start in reset
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_START_IN_RESET

  // Keep lengths to 0 to 3 and 16 to 19, so that the beat counters stay small and a burst over
  // 16 beats can still be asked for. The other length bits only widen the same checks and counters.
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) assume (cl_awlen[c*LEN_W+2+:2] == '0 && cl_awlen[c*LEN_W+5+:3] == '0);
  end

  // Clients hold a request with its fields until it is taken, and tag their data with their number
  logic [CLIENTS-1:0] past_waiting;
  logic [CLIENTS*ADDR_W-1:0] past_awaddr;
  logic [CLIENTS*LEN_W-1:0] past_awlen;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_waiting <= cl_awvalid & ~cl_awready;
    past_awaddr <= cl_awaddr;
    past_awlen <= cl_awlen;
    past_rst_n <= rst_n;
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      assume (cl_wdata[c*DATA_W+:4] == 4'(c));
      if (past_rst_n && rst_n && past_waiting[c]) begin
        assume (cl_awvalid[c]);
        assume (cl_awaddr[c*ADDR_W+:ADDR_W] == past_awaddr[c*ADDR_W+:ADDR_W]);
        assume (cl_awlen[c*LEN_W+:LEN_W] == past_awlen[c*LEN_W+:LEN_W]);
      end
    end
  end

  // Every granted burst in grant order, read by the client data
  logic [3:0] all_id [REF_DEPTH];
  logic [LEN_W-1:0] all_len [REF_DEPTH];
  logic all_local [REF_DEPTH];
  logic [3:0] all_push;
  logic [3:0] all_cw;
  logic [LEN_W-1:0] all_beat;
  logic client_last;
  assign client_last = all_beat == all_len[all_cw[2:0]];

  // Legal bursts in grant order, read by the address and data channels and then by the response
  logic [3:0] ref_id [REF_DEPTH];
  logic [3:0] ref_len [REF_DEPTH];
  logic [3:0] ref_push;
  logic [3:0] ref_aw;
  logic [3:0] ref_w;
  logic [3:0] ref_b;
  logic [3:0] ref_beat;
  logic aw_done;
  logic w_done;
  logic b_open;
  assign aw_done = m_awvalid && m_awready;
  assign w_done = m_wvalid && m_wready;
  assign b_open = ref_b != ref_aw && ref_b != ref_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_push <= '0;
      all_cw <= '0;
      all_beat <= '0;
      ref_push <= '0;
      ref_aw <= '0;
      ref_w <= '0;
      ref_b <= '0;
      ref_beat <= '0;
    end else begin
      if (taken != '0) all_push <= all_push + 1'b1;
      if (beat_taken != '0 && client_last) all_cw <= all_cw + 1'b1;
      if (beat_taken != '0) all_beat <= client_last ? '0 : all_beat + 1'b1;
      if ((taken & legal) != '0) ref_push <= ref_push + 1'b1;
      if (aw_done) ref_aw <= ref_aw + 1'b1;
      if (w_done && m_wlast) ref_w <= ref_w + 1'b1;
      if (w_done) ref_beat <= m_wlast ? 4'd0 : ref_beat + 1'b1;
      if (b_open) ref_b <= ref_b + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c]) begin
        all_id[all_push[2:0]] <= 4'(c);
        all_len[all_push[2:0]] <= cl_awlen[c*LEN_W+:LEN_W];
        all_local[all_push[2:0]] <= !legal[c];
      end
      if (taken[c] && legal[c]) begin
        ref_id[ref_push[2:0]] <= 4'(c);
        ref_len[ref_push[2:0]] <= cl_awlen[c*LEN_W+:4];
      end
    end
  end

  // Open bursts of each client from grant to response, and those that memory may answer
  logic [6:0] open [CLIENTS];
  logic [6:0] answerable [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        open[c] <= '0;
        answerable[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        open[c] <= open[c] + 7'(taken[c] && legal[c]) - 7'(response_in && m_bid == 4'(c));
        answerable[c] <= answerable[c] + 7'(b_open && ref_id[ref_b[2:0]] == 4'(c)) -
            7'(response_in && m_bid == 4'(c));
      end
    end
  end

  // A client keeps at most 64 bursts open, 63 in the port guard and one in the output register
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (rst_n && open[c] >= 7'd64) assume (!(cl_awvalid[c] && legal[c]));
    end
  end

  // Memory answers bursts whose address and last beat it has taken, and holds B until taken
  logic past_bvalid;
  logic past_bready;
  logic [3:0] past_bid;
  logic [1:0] past_bresp;
  always_ff @(posedge clk) begin
    past_bvalid <= rst_n && m_bvalid;
    past_bready <= m_bready;
    past_bid <= m_bid;
    past_bresp <= m_bresp;
  end

  always_comb begin
    if (rst_n && m_bvalid) assume (m_bid < CLIENTS && answerable[m_bid[1:0]] != 0);
    if (rst_n && past_rst_n && past_bvalid && !past_bready) begin
      assume (m_bvalid && m_bid == past_bid && m_bresp == past_bresp);
    end
  end

  // Illegal requests still to answer, whether their data is in, and the report due
  logic [CLIENTS-1:0] owes;
  logic [CLIENTS-1:0] pending;
  logic [CLIENTS-1:0] data_in;
  logic report_due;
  logic [3:0] report_client;
  logic [2:0] report_check;
  logic [CLIENTS-1:0] from_memory;
  logic [CLIENTS-1:0] local_b;
  logic [CLIENTS-1:0] held;
  logic [3:0] data_head;

  always_comb begin
    owes = '0;
    for (int slot = 0; slot < REF_DEPTH; slot++) begin
      if (3'(slot - all_cw[2:0]) < all_push - all_cw && all_id[slot] < CLIENTS) begin
        owes[all_id[slot][1:0]] = 1'b1;
      end
    end
    data_head = all_id[all_cw[2:0]];
    for (int c = 0; c < CLIENTS; c++) begin
      from_memory[c] = past_bvalid && past_bready && past_bid == 4'(c);
    end
    local_b = cl_bvalid & ~from_memory;
    held = pending & ~local_b;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      data_in <= '0;
      report_due <= 1'b0;
      report_client <= '0;
      report_check <= '0;
    end else begin
      report_due <= (taken & ~legal) != '0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (local_b[c]) begin
          pending[c] <= 1'b0;
          data_in[c] <= 1'b0;
        end
        if (beat_taken[c] && client_last && all_local[all_cw[2:0]]) data_in[c] <= 1'b1;
        if (taken[c] && !legal[c]) begin
          pending[c] <= 1'b1;
          report_client <= 4'(c);
          report_check <= burst_checks(cl_awaddr[c*ADDR_W+:ADDR_W], cl_awlen[c*LEN_W+:LEN_W]);
        end
      end
    end
  end

`ifdef INVARIANTS
  // Strengthening invariants of the induction: the order FIFO, whose model keeps its words
  // oldest first, holds the granted bursts not yet written, and the legal ones among them follow
  // the legal bursts on the port
  logic [2:0] head_slot;
  logic [2:0] second_slot;
  logic [1:0] fifo_count;
  logic [12:0] fifo_head;
  logic [12:0] fifo_second;
  logic head_legal;
  logic second_legal;
  logic [3:0] first_ref;
  logic [3:0] second_ref;
  assign head_slot = all_cw[2:0];
  assign second_slot = all_cw[2:0] + 3'd1;
  assign fifo_count = dut.u_order.count;
  assign fifo_head = dut.u_order.entry[0];
  assign fifo_second = dut.u_order.entry[1];
  assign head_legal = fifo_count != 0 && !all_local[head_slot];
  assign second_legal = fifo_count == 2 && !all_local[second_slot];
  assign first_ref = ref_push - 4'(head_legal) - 4'(second_legal);
  assign second_ref = first_ref + 4'(head_legal);

  always_comb begin
    if (rst_n && past_rst_n) begin
      p_fifo_count : assert (fifo_count <= 2 && 4'(fifo_count) == 4'(all_push - all_cw) &&
                             (!dut.u_order.shown || fifo_count != 0) && dut.u_order.hidden <= 2 &&
                             (!dut.u_order.room || fifo_count != 2));
      p_fifo_head : assert (fifo_count == 0 ||
                            fifo_head == {all_local[head_slot], all_id[head_slot], all_len[head_slot]});
      p_fifo_second : assert (fifo_count < 2 ||
                              fifo_second == {all_local[second_slot], all_id[second_slot], all_len[second_slot]});
      p_fifo_ids : assert ((fifo_count == 0 || all_id[head_slot] < CLIENTS) &&
                           (fifo_count < 2 || all_id[second_slot] < CLIENTS));
      p_beat_kept : assert (dut.beat == all_beat && (fifo_count != 0 || all_beat == 0) &&
                            (fifo_count == 0 || all_beat <= all_len[head_slot]));
      p_legal_len : assert ((!head_legal || all_len[head_slot] <= 15) &&
                            (!second_legal || all_len[second_slot] <= 15));
      p_aw_kept : assert (4'(ref_push - ref_aw) == 4'(m_awvalid));
      p_w_kept : assert (4'(first_ref - ref_w) == 4'(m_wvalid && m_wlast) && ref_beat <= ref_len[ref_w[2:0]]);
      p_head_ref : assert (!head_legal || (ref_id[first_ref[2:0]] == all_id[head_slot] &&
                                           ref_len[first_ref[2:0]] == all_len[head_slot][3:0]));
      p_second_ref : assert (!second_legal || (ref_id[second_ref[2:0]] == all_id[second_slot] &&
                                               ref_len[second_ref[2:0]] == all_len[second_slot][3:0]));
      p_beat_open : assert (!m_wvalid || m_wlast ||
                            (head_legal && first_ref == ref_w && all_beat == 8'(ref_beat) + 8'd1));
      p_beat_idle : assert (m_wvalid || (head_legal ? (first_ref == ref_w && 8'(ref_beat) == all_beat) :
                                         ref_beat == 0));
      p_b_kept : assert (4'(ref_push - ref_b) >= 4'(ref_push - ref_aw) && 4'(ref_push - ref_b) >= 4'(ref_push - ref_w) &&
                         (4'(ref_push - ref_b) <= 4'(ref_push - ref_aw) + 4'd1 ||
                          4'(ref_push - ref_b) <= 4'(ref_push - ref_w) + 4'd1));
      p_beat_next : assert (!(m_wvalid && m_wlast) || !head_legal || all_beat == 0);
    end
  end

  // Answer state: open bursts, held requests, their data and the answer in flight
  logic [CLIENTS-1:0] answering;
  logic [CLIENTS-1:0] past_answering;
  logic [6:0] queued [CLIENTS];
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      answering[c] = dut.answer_q && dut.answer_client_q == 4'(c);
      queued[c] = '0;
      for (int k = 0; k < REF_DEPTH; k++) begin
        if (4'(k) < 4'(ref_push - ref_b) && ref_id[3'(ref_b[2:0] + 3'(k))] == 4'(c)) queued[c] = queued[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_answering <= '0;
    else past_answering <= answering;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_invariant
    always_comb begin
      if (rst_n && past_rst_n) begin
        p_open_kept : assert (dut.open_q[c*7+:7] == open[c] && open[c] == answerable[c] + queued[c] &&
                              answerable[c] <= open[c] && queued[c] <= open[c] && open[c] <= 7'd64);
        p_held_kept : assert (dut.held_q[c] == held[c]);
        p_data_kept : assert (dut.held_data_q[c] == (data_in[c] && !answering[c] && !local_b[c]) &&
                              (!data_in[c] || pending[c]));
        p_local_source : assert (local_b[c] == past_answering[c]);
        p_answer_kept : assert (!answering[c] || (pending[c] && data_in[c] && open[c] == 0));
        p_pending_data : assert (!pending[c] || data_in[c] || owes[c]);
        p_local_once : assert (
            2'(fifo_count != 0 && all_id[head_slot] == 4'(c) && all_local[head_slot]) +
            2'(fifo_count == 2 && all_id[second_slot] == 4'(c) && all_local[second_slot]) ==
            2'(pending[c] && !data_in[c]));
        p_answered_empty : assert (!(pending[c] && data_in[c]) ||
                                   ((fifo_count == 0 || all_id[head_slot] != 4'(c)) &&
                                    (fifo_count < 2 || all_id[second_slot] != 4'(c))));
        p_local_last : assert (!(fifo_count == 2 && all_id[head_slot] == 4'(c) && all_local[head_slot]) ||
                               all_id[second_slot] != 4'(c));
      end
    end
  end

  always_comb begin
    if (rst_n && past_rst_n) begin
      p_answer_owner : assert (!dut.answer_q || dut.answer_client_q < CLIENTS);
      p_ref_ids : assert (ref_id[ref_b[2:0]] < CLIENTS || ref_b == ref_push);
    end
  end
`endif

`ifdef PROGRESS
  // Memory takes addresses and beats within STALL_MAX cycles, and clients send owed data at once
  logic [1:0] aw_stall;
  logic [1:0] w_stall;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall <= '0;
      w_stall <= '0;
    end else begin
      aw_stall <= (m_awvalid && !m_awready) ? aw_stall + 1'b1 : '0;
      w_stall <= (m_wvalid && !m_wready) ? w_stall + 1'b1 : '0;
    end
  end

  always_comb begin
    if (aw_stall >= STALL_MAX) assume (m_awready);
    if (w_stall >= STALL_MAX) assume (m_wready);
    if (rst_n) assume ((owes & ~cl_wvalid) == '0);
  end

  // Count the cycles a request waits with no lower client asking, and an answer whose data is in
  // with no lower client owed one
  logic [6:0] wait_cycles [CLIENTS];
  logic [2:0] answer_wait [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        wait_cycles[c] <= '0;
        answer_wait[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_awvalid[c] && !held[c] && !cl_awready[c] &&
            (cl_awvalid & ~held & CLIENTS'((1 << c) - 1)) == '0) begin
          wait_cycles[c] <= wait_cycles[c] + 1'b1;
        end else begin
          wait_cycles[c] <= '0;
        end
        if (pending[c] && data_in[c] && open[c] == 0 && !local_b[c] &&
            (pending & CLIENTS'((1 << c) - 1)) == '0) begin
          answer_wait[c] <= answer_wait[c] + 1'b1;
        end else begin
          answer_wait[c] <= '0;
        end
      end
    end
  end

  // Strengthening invariants of the induction. closed_left bounds the cycles for which the
  // address channel can stay closed from this cycle on: the first cycle after reset, the rest of
  // an address stall, and while the order queue is full, the time until its head burst leaves.
  // That time is the rest of the head's hiding and one cycle a beat for a local burst, or three
  // for a legal one, since each legal beat can wait behind a write stall of two cycles.
  logic [7:0] head_beats;
  logic [7:0] address_left;
  logic [7:0] full_left;
  logic [7:0] closed_left;
  always_comb begin
    head_beats = fifo_head[7:0] - dut.beat + 8'd1;
    address_left = m_awvalid ? 8'd2 - 8'(aw_stall) : 8'd0;
    full_left = '0;
    if (fifo_count == 2) begin
      full_left = dut.u_order.shown ? 8'd0 : 8'd3 - 8'(dut.u_order.hidden);
      if (fifo_head[12]) full_left += head_beats;
      else full_left += 8'd3 * head_beats - (m_wvalid ? 8'(w_stall) : 8'd0);
    end
    closed_left = dut.run ? 8'd0 : 8'd1;
    if (address_left > closed_left) closed_left = address_left;
    if (full_left > closed_left) closed_left = full_left;
  end

  always_comb begin
    if (rst_n && past_rst_n) begin
      p_stall_kept : assert (aw_stall <= STALL_MAX && (aw_stall == 0 || m_awvalid) &&
                             w_stall <= STALL_MAX && (w_stall == 0 || m_wvalid));
      p_room_kept : assert (dut.run ? dut.u_order.room == (fifo_count != 2) : fifo_count == 0);
      p_len_kept : assert ((fifo_count == 0 || (fifo_head[3:2] == 0 && fifo_head[7:5] == 0)) &&
                           (fifo_count < 2 || (fifo_second[3:2] == 0 && fifo_second[7:5] == 0)));
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_left
    always_comb begin
      if (rst_n && past_rst_n) begin
        p_wait_left : assert (8'(wait_cycles[c]) + closed_left < GRANT_BOUND);
        p_answer_left : assert (answer_wait[c] <= 2 && (answer_wait[c] == 0 || answering[c] || local_b[c]) &&
                                (answer_wait[c] < 2 || local_b[c]));
      end
    end
  end

  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_grant_bound : assert (wait_cycles[c] < GRANT_BOUND);
        p_answer_bound : assert (answer_wait[c] < ANSWER_BOUND);
      end
    end
  end
`elsif ANSWER
  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_b_route : assert (!from_memory[c] || cl_bvalid[c]);
        p_b_local : assert (!local_b[c] || (pending[c] && data_in[c] && open[c] == 0 && cl_bresp == SLVERR));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_one_response : assert ((cl_bvalid & (cl_bvalid - 1'b1)) == '0);
      p_bresp_route : assert (from_memory == '0 || cl_bresp == past_bresp);
      p_bready : assert ((local_b != '0) == !past_bready);
    end
  end
`elsif ORDER
  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_data_owner : assert (!beat_taken[c] || (all_push != all_cw && data_head == 4'(c)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_ref_room : assert (4'(ref_push - ref_b) <= REF_DEPTH && 4'(all_push - all_cw) <= REF_DEPTH);
      p_aw_order : assert (!m_awvalid || (ref_push != ref_aw && m_awid == ref_id[ref_aw[2:0]] &&
                                          m_awlen[3:0] == ref_len[ref_aw[2:0]]));
      p_w_granted : assert (!m_wvalid || ref_push != ref_w);
      p_w_order : assert (!m_wvalid || m_wdata[3:0] == ref_id[ref_w[2:0]]);
      p_w_last : assert (!m_wvalid || m_wlast == (ref_beat == ref_len[ref_w[2:0]]));
    end
  end
`else
  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_held_refused : assert (!held[c] || !cl_awready[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_one_grant : assert ((taken & (taken - 1'b1)) == '0);
      p_one_writer : assert ((cl_wready & (cl_wready - 1'b1)) == '0);
      p_aw_legal : assert (!m_awvalid || (burst_checks(m_awaddr, m_awlen) == '0 && m_awid < CLIENTS));
      p_report : assert (illegal_valid == report_due && (!illegal_valid ||
                         (illegal_client == report_client && illegal_check == report_check)));
    end
  end
`endif

endmodule
