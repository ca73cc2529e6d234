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

  function automatic logic burst_legal(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return len <= 8'd15 && addr[4:0] == 5'd0 && {1'b0, addr[11:5]} + {4'd0, len[3:0]} < 8'd128;
  endfunction

  logic [CLIENTS-1:0] legal;
  logic [CLIENTS-1:0] taken;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = burst_legal(cl_araddr[c*ADDR_W+:ADDR_W], cl_arlen[c*LEN_W+:LEN_W]);
    end
    taken = cl_arvalid & cl_arready;
  end

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Clients ask for legal bursts only; the local answer to an illegal one is checked in simulation
  always_comb begin
    if (rst_n) assume ((cl_arvalid & ~legal) == '0);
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

`ifdef PROGRESS
  // Memory takes an address within STALL_MAX cycles
  int stall;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= 0;
    else if (m_arvalid && !m_arready) stall <= stall + 1;
    else stall <= 0;
  end

  always_comb begin
    if (stall >= STALL_MAX) assume (m_arready);
  end
`endif

  // Reference of the request in the output register
  logic ref_valid;
  logic [3:0] ref_id;
  logic [ADDR_W-1:0] ref_addr;
  logic [LEN_W-1:0] ref_len;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
    end else if (taken != '0) begin
      ref_valid <= 1'b1;
    end else if (m_arvalid && m_arready) begin
      ref_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c]) begin
        ref_id <= 4'(c);
        ref_addr <= cl_araddr[c*ADDR_W+:ADDR_W];
        ref_len <= cl_arlen[c*LEN_W+:LEN_W];
      end
    end
  end

  // Count the cycles a request waits with no lower client asking
  int wait_cycles [CLIENTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) wait_cycles[c] <= 0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (cl_arvalid[c] && legal[c] && !cl_arready[c] &&
            (cl_arvalid & legal & CLIENTS'((1 << c) - 1)) == '0) begin
          wait_cycles[c] <= wait_cycles[c] + 1;
        end else begin
          wait_cycles[c] <= 0;
        end
      end
    end
  end

  // Route check of the read data
  logic past_rvalid;
  logic [3:0] past_rid;
  logic [255:0] past_rdata;
  logic [1:0] past_rresp;
  logic past_rlast;
  always_ff @(posedge clk) begin
    past_rvalid <= m_rvalid;
    past_rid <= m_rid;
    past_rdata <= m_rdata;
    past_rresp <= m_rresp;
    past_rlast <= m_rlast;
  end

  // Properties
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (rst_n && past_rst_n) begin
        p_grant_legal : assert (!taken[c] || legal[c]);
`ifdef PROGRESS
        p_grant_bound : assert (wait_cycles[c] < GRANT_BOUND);
`endif
        p_rvalid_route : assert (cl_rvalid[c] == (past_rvalid && past_rid == 4'(c)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_rst_n) begin
      p_one_grant : assert ((taken & (taken - 1'b1)) == '0);
      p_no_report : assert (!illegal_valid);
      p_issue_matches : assert (m_arvalid == ref_valid);
      p_issue_fields : assert (!m_arvalid || (m_arid == ref_id && m_araddr == ref_addr && m_arlen == ref_len));
      p_issue_legal : assert (!m_arvalid || (burst_legal(m_araddr, m_arlen) && m_arid < CLIENTS));
      p_rdata_route : assert (!(|cl_rvalid) || (cl_rdata == past_rdata && cl_rresp == past_rresp &&
                                                 cl_rlast == past_rlast));
      p_rready : assert (m_rready);
    end
  end

endmodule
