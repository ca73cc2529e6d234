// Write arbiter proof harness
module amv_axi_wr_arb_formal (
    input logic          clk,
    input logic          rst_n,
    input logic [  2:0]  cl_awvalid,
    input logic [119:0]  cl_awaddr,
    input logic [ 23:0]  cl_awlen,
    input logic [  2:0]  cl_wvalid,
    input logic [767:0]  cl_wdata,
    input logic [ 95:0]  cl_wstrb,
    input logic          m_awready,
    input logic          m_wready,
    input logic          m_bvalid,
    input logic [  3:0]  m_bid,
    input logic [  1:0]  m_bresp
);

  localparam int CLIENTS = 3;
  localparam int ADDR_W = 40;
  localparam int LEN_W = 8;
  localparam int DATA_W = 256;
  localparam int STALL_MAX = 2;
  localparam int GRANT_BOUND = 64;
  localparam int REF_DEPTH = 8;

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
      .CLIENTS(CLIENTS)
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

  function automatic logic burst_legal(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return len <= 8'd15 && addr[4:0] == 5'd0 && {1'b0, addr[11:5]} + {4'd0, len[3:0]} < 8'd128;
  endfunction

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS-1:0] taken;
  logic [CLIENTS-1:0] beat_taken;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = burst_legal(cl_awaddr[c*ADDR_W+:ADDR_W], cl_awlen[c*LEN_W+:LEN_W]);
    end
    taken = cl_awvalid & cl_awready;
    beat_taken = cl_wvalid & cl_wready;
  end

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Clients ask for legal bursts only; the local answer to an illegal one is checked in simulation
  always_comb begin
    if (rst_n) assume ((cl_awvalid & ~legal) == '0);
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

  // Reference queue of granted bursts, read once by the address and once by the data channel
  logic [3:0] ref_id [REF_DEPTH];
  logic [3:0] ref_len [REF_DEPTH];
  logic [3:0] ref_push;
  logic [3:0] ref_aw;
  logic [3:0] ref_w;
  logic [3:0] ref_beat;
  logic [3:0] ref_cw;
  logic [3:0] ref_cbeat;
  logic client_last;
  logic aw_done;
  logic w_done;
  assign aw_done = m_awvalid && m_awready;
  assign w_done = m_wvalid && m_wready;
  assign client_last = ref_cbeat == ref_len[ref_cw[2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_push <= '0;
      ref_aw <= '0;
      ref_w <= '0;
      ref_beat <= '0;
      ref_cw <= '0;
      ref_cbeat <= '0;
    end else begin
      if (beat_taken != '0 && client_last) ref_cw <= ref_cw + 1'b1;
      if (beat_taken != '0) ref_cbeat <= client_last ? 4'd0 : ref_cbeat + 1'b1;
      if (taken != '0) ref_push <= ref_push + 1'b1;
      if (aw_done) ref_aw <= ref_aw + 1'b1;
      if (w_done && m_wlast) ref_w <= ref_w + 1'b1;
      if (w_done) ref_beat <= m_wlast ? 4'd0 : ref_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c]) begin
        ref_id[ref_push[2:0]] <= 4'(c);
        ref_len[ref_push[2:0]] <= cl_awlen[c*LEN_W+:4];
      end
    end
  end

  // Bursts whose data a client still owes
  logic [CLIENTS-1:0] owes;
  logic [3:0] data_head;
  always_comb begin
    owes = '0;
    for (int slot = 0; slot < REF_DEPTH; slot++) begin
      if (3'(slot - ref_cw[2:0]) < ref_push - ref_cw && ref_id[slot] < CLIENTS) begin
        owes[ref_id[slot][1:0]] = 1'b1;
      end
    end
    data_head = ref_id[ref_cw[2:0]];
  end

`ifdef PROGRESS
  // Memory takes addresses and beats within STALL_MAX cycles, and clients send owed data at once
  int aw_stall;
  int w_stall;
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
    if (aw_stall >= STALL_MAX) assume (m_awready);
    if (w_stall >= STALL_MAX) assume (m_wready);
    if (rst_n) assume ((owes & ~cl_wvalid) == '0);
  end
`endif

  // Count the cycles a request waits with no lower client asking
  int wait_cycles [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) wait_cycles[c] <= 0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_awvalid[c] && legal[c] && !cl_awready[c] &&
            (cl_awvalid & legal & CLIENTS'((1 << c) - 1)) == '0) begin
          wait_cycles[c] <= wait_cycles[c] + 1;
        end else begin
          wait_cycles[c] <= 0;
        end
      end
    end
  end

  // Route check of the write responses
  logic past_bvalid;
  logic [3:0] past_bid;
  logic [1:0] past_bresp;
  always_ff @(posedge clk) begin
    past_bvalid <= m_bvalid;
    past_bid <= m_bid;
    past_bresp <= m_bresp;
  end

  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_grant_legal : assert (!taken[c] || legal[c]);
        p_bvalid_route : assert (cl_bvalid[c] == (past_bvalid && past_bid == 4'(c)));
        p_data_owner : assert (!beat_taken[c] || (ref_push != ref_cw && data_head == 4'(c)));
`ifdef PROGRESS
        p_grant_bound : assert (wait_cycles[c] < GRANT_BOUND);
`endif
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_one_grant : assert ((taken & (taken - 1'b1)) == '0);
      p_no_report : assert (!illegal_valid);
      p_one_writer : assert ((cl_wready & (cl_wready - 1'b1)) == '0);
      p_ref_room : assert (4'(ref_push - ref_w) <= REF_DEPTH);
      p_aw_order : assert (!m_awvalid || (4'(ref_push - ref_aw) != 0 && m_awid == ref_id[ref_aw[2:0]] &&
                                          m_awlen[3:0] == ref_len[ref_aw[2:0]]));
      p_aw_legal : assert (!m_awvalid || (burst_legal(m_awaddr, m_awlen) && m_awid < CLIENTS));
      p_w_granted : assert (!m_wvalid || 4'(ref_push - ref_w) != 0);
      p_w_order : assert (!m_wvalid || m_wdata[3:0] == ref_id[ref_w[2:0]]);
      p_w_last : assert (!m_wvalid || m_wlast == (ref_beat == ref_len[ref_w[2:0]]));
      p_bresp_route : assert (!(|cl_bvalid) || cl_bresp == past_bresp);
      p_bready : assert (m_bready);
    end
  end

endmodule
