// AXI port guard proof harness
module amv_axi_guard_formal (
    input logic          clk,
    input logic          por_n,
    input logic          rst_n,
    input logic          core_arvalid,
    input logic [  3:0]  core_arid,
    input logic [  3:0]  ar_addr,
    input logic [  7:0]  core_arlen,
    input logic          core_rready,
    input logic          core_awvalid,
    input logic [  3:0]  core_awid,
    input logic [  3:0]  aw_addr,
    input logic [  7:0]  core_awlen,
    input logic          core_wvalid,
    input logic [  3:0]  w_data,
    input logic [  3:0]  w_strb,
    input logic          core_bready,
    input logic          m_axi_arready,
    input logic          m_axi_rvalid,
    input logic [  3:0]  m_axi_rid,
    input logic [  3:0]  r_data,
    input logic [  1:0]  m_axi_rresp,
    input logic          m_axi_rlast,
    input logic          m_axi_awready,
    input logic          m_axi_wready,
    input logic          m_axi_bvalid,
    input logic [  3:0]  m_axi_bid,
    input logic [  1:0]  m_axi_bresp
);

  localparam int STALL_MAX = 2;
  localparam int BEAT_GAP = 8;
  localparam int QUEUE_DEPTH = 4;

  // Narrow payloads keep the proof small; the guard passes the other bits alike
  logic [39:0] core_araddr;
  logic [39:0] core_awaddr;
  logic [255:0] core_wdata;
  logic [31:0] core_wstrb;
  assign core_araddr = {31'd0, ar_addr, 5'd0};
  assign core_awaddr = {31'd0, aw_addr, 5'd0};
  assign core_wdata = {252'd0, w_data};
  assign core_wstrb = {28'd0, w_strb};

  logic [255:0] m_axi_rdata;
  assign m_axi_rdata = {252'd0, r_data};

  logic core_arready;
  logic core_rvalid;
  logic [3:0] core_rid;
  logic [255:0] core_rdata;
  logic [1:0] core_rresp;
  logic core_rlast;
  logic core_awready;
  logic core_wready;
  logic core_bvalid;
  logic [3:0] core_bid;
  logic [1:0] core_bresp;
  logic m_axi_arvalid;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rready;
  logic m_axi_awvalid;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic axi_idle;

  // Core reset as the guard gives it to the core
  logic core_rst_n;

  amv_axi_guard #(
      .READS_W    (2),
      .WRITES_W   (2),
      .WLEN_DEPTH (2),
      .WLEN_ADDR_W(1)
  ) dut (
      .clk          (clk),
      .por_n        (por_n),
      .rst_n        (rst_n),
      .core_rst_n   (core_rst_n),
      .core_arvalid (core_arvalid),
      .core_arready (core_arready),
      .core_arid    (core_arid),
      .core_araddr  (core_araddr),
      .core_arlen   (core_arlen),
      .core_rvalid  (core_rvalid),
      .core_rready  (core_rready),
      .core_rid     (core_rid),
      .core_rdata   (core_rdata),
      .core_rresp   (core_rresp),
      .core_rlast   (core_rlast),
      .core_awvalid (core_awvalid),
      .core_awready (core_awready),
      .core_awid    (core_awid),
      .core_awaddr  (core_awaddr),
      .core_awlen   (core_awlen),
      .core_wvalid  (core_wvalid),
      .core_wready  (core_wready),
      .core_wdata   (core_wdata),
      .core_wstrb   (core_wstrb),
      .core_bvalid  (core_bvalid),
      .core_bready  (core_bready),
      .core_bid     (core_bid),
      .core_bresp   (core_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .axi_idle     (axi_idle)
  );

  // Power on once, with the core in reset too
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!por_n && !rst_n);
    else assume (por_n);
  end

  // Handshakes
  logic ar_core;
  logic aw_core;
  logic w_core;
  logic ar_port;
  logic r_port;
  logic r_last_port;
  logic aw_port;
  logic w_port;
  logic w_last_port;
  logic b_port;
  assign ar_core = core_arvalid && core_arready;
  assign aw_core = core_awvalid && core_awready;
  assign w_core = core_wvalid && core_wready;
  assign ar_port = m_axi_arvalid && m_axi_arready;
  assign r_port = m_axi_rvalid && m_axi_rready;
  assign r_last_port = r_port && m_axi_rlast;
  assign aw_port = m_axi_awvalid && m_axi_awready;
  assign w_port = m_axi_wvalid && m_axi_wready;
  assign w_last_port = w_port && m_axi_wlast;
  assign b_port = m_axi_bvalid && m_axi_bready;

  // Bursts open from the core side and from the port side
  logic [3:0] reads_open;
  logic [3:0] writes_open;
  logic [7:0] beats_owed;
  logic [3:0] port_reads;
  logic [3:0] port_writes_done;
  logic [3:0] port_aw_ahead;
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      reads_open <= '0;
      writes_open <= '0;
      beats_owed <= '0;
      port_reads <= '0;
      port_writes_done <= '0;
      port_aw_ahead <= '0;
    end else begin
      reads_open <= reads_open + ar_core - r_last_port;
      writes_open <= writes_open + aw_core - b_port;
      beats_owed <= beats_owed + (aw_core ? {4'd0, core_awlen[3:0]} + 8'd1 : 8'd0) - w_port;
      port_reads <= port_reads + ar_port - r_last_port;
      port_writes_done <= port_writes_done + w_last_port - b_port;
      port_aw_ahead <= port_aw_ahead + aw_port - w_last_port;
    end
  end

  // Burst lengths in the order the core gave the addresses
  logic [3:0] len_queue [QUEUE_DEPTH];
  logic [2:0] len_push;
  logic [2:0] len_pop;
  logic [3:0] beat;
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      len_push <= '0;
      len_pop <= '0;
      beat <= '0;
    end else begin
      if (aw_core) len_push <= len_push + 1'b1;
      if (w_last_port) len_pop <= len_pop + 1'b1;
      if (w_port) beat <= m_axi_wlast ? 4'd0 : beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_core) len_queue[len_push[1:0]] <= core_awlen[3:0];
  end

  // The core holds its requests while out of reset, and sends legal lengths
  logic past_core_rst_n = 1'b0;
  logic past_ar_wait;
  logic past_aw_wait;
  logic past_w_wait;
  logic [15:0] past_ar;
  logic [15:0] past_aw;
  logic [7:0] past_w;
  always_ff @(posedge clk) begin
    past_core_rst_n <= core_rst_n;
    past_ar_wait <= core_arvalid && !core_arready;
    past_aw_wait <= core_awvalid && !core_awready;
    past_w_wait <= core_wvalid && !core_wready;
    past_ar <= {core_arid, ar_addr, core_arlen};
    past_aw <= {core_awid, aw_addr, core_awlen};
    past_w <= {w_data, w_strb};
  end

  always_comb begin
    assume (core_arlen <= 8'd15 && core_awlen <= 8'd15);
    if (core_rst_n && past_core_rst_n) begin
      if (past_ar_wait) assume (core_arvalid && {core_arid, ar_addr, core_arlen} == past_ar);
      if (past_aw_wait) assume (core_awvalid && {core_awid, aw_addr, core_awlen} == past_aw);
      if (past_w_wait) assume (core_wvalid && {w_data, w_strb} == past_w);
    end
  end

  // The memory answers only open bursts and holds its responses until taken
  logic past_r_wait;
  logic past_b_wait;
  logic [10:0] past_r;
  logic [5:0] past_b;
  always_ff @(posedge clk) begin
    past_r_wait <= m_axi_rvalid && !m_axi_rready;
    past_b_wait <= m_axi_bvalid && !m_axi_bready;
    past_r <= {m_axi_rid, r_data, m_axi_rresp, m_axi_rlast};
    past_b <= {m_axi_bid, m_axi_bresp};
  end

  always_comb begin
    if (port_reads == '0) assume (!m_axi_rvalid);
    if (port_writes_done == '0) assume (!m_axi_bvalid);
    if (started && past_r_wait) assume (m_axi_rvalid && {m_axi_rid, r_data, m_axi_rresp, m_axi_rlast} == past_r);
    if (started && past_b_wait) assume (m_axi_bvalid && {m_axi_bid, m_axi_bresp} == past_b);
  end

`ifdef PROGRESS
  // The memory takes addresses and data within STALL_MAX cycles
  int aw_stall;
  int w_stall;
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      aw_stall <= 0;
      w_stall <= 0;
    end else begin
      aw_stall <= (m_axi_awvalid && !m_axi_awready) ? aw_stall + 1 : 0;
      w_stall <= (m_axi_wvalid && !m_axi_wready) ? w_stall + 1 : 0;
    end
  end

  always_comb begin
    if (aw_stall >= STALL_MAX) assume (m_axi_awready);
    if (w_stall >= STALL_MAX) assume (m_axi_wready);
  end
`endif

  // Drain after a core reset until nothing is open
  logic drain;
  logic drain_next;
  assign drain_next = (drain || !core_rst_n) &&
      !(core_rst_n && reads_open == '0 && writes_open == '0 && beats_owed == '0);
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) drain <= 1'b1;
    else drain <= drain_next;
  end

  // Cycles without a write beat while the guard owes one after a core reset
  int gap;
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) gap <= 0;
    else if ((drain || !core_rst_n) && beats_owed != '0 && !w_port) gap <= gap + 1;
    else gap <= 0;
  end

  // Quiet in the cycle before, as the idle flag is a cycle late
  logic past_quiet;
  always_ff @(posedge clk) begin
    past_quiet <= reads_open == '0 && writes_open == '0 && beats_owed == '0;
  end

  // Port stability, on the payload bits that the core drives
  logic past_port_ar_wait;
  logic past_port_aw_wait;
  logic past_port_w_wait;
  logic [15:0] past_port_ar;
  logic [15:0] past_port_aw;
  logic [8:0] past_port_w;
  always_ff @(posedge clk) begin
    past_port_ar_wait <= m_axi_arvalid && !m_axi_arready;
    past_port_aw_wait <= m_axi_awvalid && !m_axi_awready;
    past_port_w_wait <= m_axi_wvalid && !m_axi_wready;
    past_port_ar <= {m_axi_arid, m_axi_araddr[8:5], m_axi_arlen};
    past_port_aw <= {m_axi_awid, m_axi_awaddr[8:5], m_axi_awlen};
    past_port_w <= {m_axi_wdata[3:0], m_axi_wstrb[3:0], m_axi_wlast};
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started) begin
      p_closed : assert (!(drain || !core_rst_n) ||
                         (!core_arready && !core_awready && !core_wready && !core_rvalid && !core_bvalid));
      p_ar_held : assert (!past_port_ar_wait ||
                          (m_axi_arvalid && {m_axi_arid, m_axi_araddr[8:5], m_axi_arlen} == past_port_ar));
      p_aw_held : assert (!past_port_aw_wait ||
                          (m_axi_awvalid && {m_axi_awid, m_axi_awaddr[8:5], m_axi_awlen} == past_port_aw));
      p_w_held : assert (!past_port_w_wait ||
                         (m_axi_wvalid && {m_axi_wdata[3:0], m_axi_wstrb[3:0], m_axi_wlast} == past_port_w));
      p_w_after_aw : assert (!m_axi_wvalid || port_aw_ahead != '0);
      p_w_owed : assert (!m_axi_wvalid || beats_owed != '0);
      p_wlast : assert (!m_axi_wvalid || m_axi_wlast == (beat == len_queue[len_pop[1:0]]));
      p_idle : assert (!axi_idle || past_quiet);
`ifdef PROGRESS
      p_fill_progress : assert (gap < BEAT_GAP);
`endif
    end
  end

endmodule
