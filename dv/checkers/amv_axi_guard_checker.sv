// AXI port guard checker
module amv_axi_guard_checker #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int STRB_W = 32,
    parameter int LEN_W  = 8
) (
    input logic              clk,
    input logic              por_n,
    input logic              rst_n,
    input logic              core_live,
    input logic              port_live,
    input logic              idle_now,
    input logic              axi_idle,
    input logic              core_arvalid,
    input logic              core_arready,
    input logic              core_awvalid,
    input logic              core_awready,
    input logic [ LEN_W-1:0] core_awlen,
    input logic              core_wready,
    input logic              core_rvalid,
    input logic              core_rready,
    input logic [  ID_W-1:0] core_rid,
    input logic [DATA_W-1:0] core_rdata,
    input logic [       1:0] core_rresp,
    input logic              core_rlast,
    input logic              core_bvalid,
    input logic              core_bready,
    input logic [  ID_W-1:0] core_bid,
    input logic [       1:0] core_bresp,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic [  ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [ LEN_W-1:0] m_axi_arlen,
    input logic [       2:0] m_axi_arsize,
    input logic [       1:0] m_axi_arburst,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    input logic [  ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [       1:0] m_axi_rresp,
    input logic              m_axi_rlast,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [  ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [ LEN_W-1:0] m_axi_awlen,
    input logic [       2:0] m_axi_awsize,
    input logic [       1:0] m_axi_awburst,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic [  ID_W-1:0] m_axi_bid,
    input logic [       1:0] m_axi_bresp
);

  // Port legality on the guard's own reset
  amv_axi_checker #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .STRB_W(STRB_W),
      .LEN_W (LEN_W)
  ) u_port (
      .clk    (clk),
      .rst_n  (por_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  // Responses toward the core
  amv_valid_ready_checker #(
      .WIDTH(ID_W + DATA_W + 3)
  ) u_core_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(core_rvalid),
      .ready(core_rready),
      .data ({core_rid, core_rdata, core_rresp, core_rlast})
  );

  amv_valid_ready_checker #(
      .WIDTH(ID_W + 2)
  ) u_core_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(core_bvalid),
      .ready(core_bready),
      .data ({core_bid, core_bresp})
  );

  // Core side shut while the core is in reset
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!por_n)
      !rst_n |-> !core_arready && !core_awready && !core_wready && !core_rvalid && !core_bvalid)
  else $error("%m: core side open during the core reset");

  a_closed_until_idle :
  assert property (@(posedge clk) disable iff (!por_n)
      !core_live |-> !core_arready && !core_awready && !core_wready && !core_rvalid && !core_bvalid)
  else $error("%m: core side open while draining");

  // Responses absorbed while closed
  a_absorb :
  assert property (@(posedge clk) disable iff (!por_n)
      !core_live && port_live |-> m_axi_rready && m_axi_bready)
  else $error("%m: response held while the core side is closed");

  // No response taken in the guard's own reset
  a_reset_closed :
  assert property (@(posedge clk) !por_n |-> !m_axi_rready && !m_axi_bready)
  else $error("%m: response taken during the power-on reset");

  // Reopen only after the port went idle
  a_reopen_idle :
  assert property (@(posedge clk) disable iff (!por_n) $rose(core_live) |-> axi_idle)
  else $error("%m: core side reopened with transactions outstanding");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!por_n)
      idle_now |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rvalid && !m_axi_bvalid)
  else $error("%m: port busy while idle");

  // Bursts open from the core side and from the port side, and write beats owed
  localparam int STALL_MAX = 2;
  localparam int BEAT_GAP = 8;
  logic        ar_core;
  logic        aw_core;
  logic        r_last_port;
  logic        w_port;
  logic        b_port;
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned beats_owed;
  int unsigned port_aw_ahead;
  assign ar_core = core_arvalid && core_arready;
  assign aw_core = core_awvalid && core_awready;
  assign r_last_port = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign w_port = m_axi_wvalid && m_axi_wready;
  assign b_port = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      reads_open <= 0;
      writes_open <= 0;
      beats_owed <= 0;
      port_aw_ahead <= 0;
    end else begin
      reads_open <= reads_open + ar_core - r_last_port;
      writes_open <= writes_open + aw_core - b_port;
      beats_owed <= beats_owed + (aw_core ? core_awlen + 1 : 0) - w_port;
      port_aw_ahead <= port_aw_ahead + (m_axi_awvalid && m_axi_awready) - (w_port && m_axi_wlast);
    end
  end

  // Write beats only behind their address and only when owed
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!por_n) m_axi_wvalid |-> port_aw_ahead != 0)
  else $error("%m: write beat ahead of its address");

  a_w_owed :
  assert property (@(posedge clk) disable iff (!por_n) m_axi_wvalid |-> beats_owed != 0)
  else $error("%m: write beat that no burst owes");

  // Idle only after a quiet cycle, as the flag is registered
  a_idle_after_quiet :
  assert property (@(posedge clk) disable iff (!por_n)
      axi_idle |-> $past(reads_open == 0 && writes_open == 0 && beats_owed == 0))
  else $error("%m: idle flag with a burst open in the cycle before");

  // After a core reset, owed beats leave with short gaps. Cycles in which memory holds an
  // address or a beat longer than the proof allows restart the count, as the bound assumes them.
  logic drain;
  int unsigned gap;
  int unsigned aw_stall;
  int unsigned w_stall;
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      drain <= 1'b1;
      gap <= 0;
      aw_stall <= 0;
      w_stall <= 0;
    end else begin
      drain <= (drain || !rst_n) && !(rst_n && reads_open == 0 && writes_open == 0 && beats_owed == 0);
      aw_stall <= (m_axi_awvalid && !m_axi_awready) ? aw_stall + 1 : 0;
      w_stall <= (m_axi_wvalid && !m_axi_wready) ? w_stall + 1 : 0;
      if ((drain || !rst_n) && beats_owed != 0 && !w_port && aw_stall < STALL_MAX && w_stall < STALL_MAX) begin
        gap <= gap + 1;
      end else begin
        gap <= 0;
      end
    end
  end

  a_fill_progress :
  assert property (@(posedge clk) disable iff (!por_n) gap < BEAT_GAP)
  else $error("%m: no owed write beat for %0d cycles after a core reset", gap);

endmodule
