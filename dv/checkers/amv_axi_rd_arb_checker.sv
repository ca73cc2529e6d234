// Read arbiter checker
module amv_axi_rd_arb_checker #(
    parameter int CLIENTS = 7,
    parameter int ID_W    = 4,
    parameter int ADDR_W  = 40,
    parameter int LEN_W   = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       CLIENTS-1:0] cl_arvalid,
    input logic [       CLIENTS-1:0] cl_arready,
    input logic [CLIENTS*ADDR_W-1:0] cl_araddr,
    input logic [ CLIENTS*LEN_W-1:0] cl_arlen,
    input logic [       CLIENTS-1:0] cl_rvalid,
    input logic                      m_arvalid,
    input logic                      m_arready,
    input logic [          ID_W-1:0] m_arid,
    input logic [        ADDR_W-1:0] m_araddr,
    input logic [         LEN_W-1:0] m_arlen,
    input logic                      m_rvalid,
    input logic [          ID_W-1:0] m_rid
);

  logic [CLIENTS-1:0] legal;

  // Recompute burst legality per client
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      legal[c] = amv_axi_rules::burst_legal(64'(cl_araddr[c*ADDR_W+:ADDR_W]),
                                            8'(cl_arlen[c*LEN_W+:LEN_W]));
    end
  end

  // One grant at a time, to the lowest legal requester, never to an illegal one
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_arvalid & cl_arready))
  else $error("%m: two read requests taken in one cycle");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_priority :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_arvalid[c] && cl_arready[c] |-> (cl_arvalid & legal & ((1 << c) - 1)) == 0)
    else $error("%m: client %0d granted over a lower client number", c);

    a_illegal_refused :
    assert property (@(posedge clk) disable iff (!rst_n) cl_arvalid[c] && !legal[c] |-> !cl_arready[c])
    else $error("%m: illegal request of client %0d taken", c);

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
    // Read beats reach the client of their ID in the next cycle
    a_r_route :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rvalid[c] == $past(m_rvalid && m_rid == c))
    else $error("%m: read beat of client %0d misrouted", c);

    // A legal request with no lower one is granted once the output is free
    a_grant_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && cl_arvalid[c] && legal[c] && (cl_arvalid & legal & ((1 << c) - 1)) == 0 &&
        (!m_arvalid || m_arready) |-> cl_arready[c])
    else $error("%m: client %0d waits with the output free", c);
  end

endmodule
