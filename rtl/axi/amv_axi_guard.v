// AXI port guard
module amv_axi_guard (
    clk,
    por_n,
    rst_n,
    core_rst_n,
    core_arvalid,
    core_arready,
    core_arid,
    core_araddr,
    core_arlen,
    core_rvalid,
    core_rready,
    core_rid,
    core_rdata,
    core_rresp,
    core_rlast,
    core_awvalid,
    core_awready,
    core_awid,
    core_awaddr,
    core_awlen,
    core_wvalid,
    core_wready,
    core_wdata,
    core_wstrb,
    core_bvalid,
    core_bready,
    core_bid,
    core_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    axi_idle
);

  `include "amv_axi.vh"

  parameter integer READS_W = 6;
  parameter integer WRITES_W = 6;
  parameter integer WLEN_DEPTH = 8;
  parameter integer WLEN_ADDR_W = 3;

  localparam integer BURST_LEN_W = 4;
  localparam integer ADDR_CH_W = AMV_AXI_ID_W + AMV_AXI_ADDR_W + AMV_AXI_LEN_W;
  localparam integer W_CH_W = AMV_AXI_DATA_W + AMV_AXI_STRB_W + 1;
  localparam [READS_W-1:0] READS_MAX = {READS_W{1'b1}};
  localparam [WRITES_W-1:0] WRITES_MAX = {WRITES_W{1'b1}};

  input wire clk;
  input wire por_n;
  input wire rst_n;
  output wire core_rst_n;

  // Core side
  input wire core_arvalid;
  output wire core_arready;
  input wire [AMV_AXI_ID_W-1:0] core_arid;
  input wire [AMV_AXI_ADDR_W-1:0] core_araddr;
  input wire [AMV_AXI_LEN_W-1:0] core_arlen;
  output wire core_rvalid;
  input wire core_rready;
  output wire [AMV_AXI_ID_W-1:0] core_rid;
  output wire [AMV_AXI_DATA_W-1:0] core_rdata;
  output wire [1:0] core_rresp;
  output wire core_rlast;
  input wire core_awvalid;
  output wire core_awready;
  input wire [AMV_AXI_ID_W-1:0] core_awid;
  input wire [AMV_AXI_ADDR_W-1:0] core_awaddr;
  input wire [AMV_AXI_LEN_W-1:0] core_awlen;
  input wire core_wvalid;
  output wire core_wready;
  input wire [AMV_AXI_DATA_W-1:0] core_wdata;
  input wire [AMV_AXI_STRB_W-1:0] core_wstrb;
  output wire core_bvalid;
  input wire core_bready;
  output wire [AMV_AXI_ID_W-1:0] core_bid;
  output wire [1:0] core_bresp;

  // AXI master port
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AMV_AXI_ID_W-1:0] m_axi_arid;
  output wire [AMV_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AMV_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AMV_AXI_ID_W-1:0] m_axi_rid;
  input wire [AMV_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AMV_AXI_ID_W-1:0] m_axi_awid;
  output wire [AMV_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [AMV_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AMV_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [AMV_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AMV_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  output reg axi_idle;

  wire por_sync_n;
  wire core_rst_sync_n;
  reg core_opened;
  wire core_live;
  reg port_live;
  wire fill_active;
  wire idle_now;

  wire ar_in_ready;
  wire ar_accept;
  wire r_done;
  reg [READS_W-1:0] reads;

  wire aw_in_ready;
  wire aw_open;
  wire aw_accept;
  wire aw_issued;
  wire b_done;
  reg [WRITES_W-1:0] writes;
  reg [WRITES_W-1:0] bursts_ahead;

  wire wlen_in_ready;
  wire wlen_valid;
  wire [BURST_LEN_W-1:0] wlen_head;
  wire [WLEN_ADDR_W:0] wlen_level;
  reg [BURST_LEN_W-1:0] beat;
  wire beat_last;
  wire w_in_valid;
  wire w_in_ready;
  wire w_accept;
  wire [W_CH_W-1:0] w_in_data;
  wire w_out_valid;
  wire w_out_last;
  wire w_out_ready;
  wire w_issue_allowed;

  // Release the power-on reset on clk
  amv_reset_sync u_por_sync (
      .clk        (clk),
      .rst_async_n(por_n),
      .rst_sync_n (por_sync_n)
  );

  // Sample the core reset on clk and reset the core from this copy. The core's registers then
  // change only at clock edges, and the core side closes at the edge at which they are reset,
  // so no register here sees a core-side input change between edges.
  amv_sync_2ff #(
      .WIDTH(1)
  ) u_core_rst_sync (
      .clk  (clk),
      .rst_n(por_n),
      .d    (rst_n),
      .q    (core_rst_sync_n)
  );

  assign core_rst_n = core_rst_sync_n;

  // Take no response while the guard itself is in reset
  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      port_live <= 1'b0;
    end else begin
      port_live <= 1'b1;
    end
  end

  // Open the core side again only once nothing is outstanding
  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      core_opened <= 1'b0;
    end else begin
      core_opened <= core_rst_sync_n & (core_opened | idle_now);
    end
  end

  assign core_live = core_opened & core_rst_sync_n;
  assign fill_active = ~core_live;

  // Read address slice
  assign core_arready = ar_in_ready & core_live & (reads != READS_MAX);
  assign ar_accept = core_arvalid & core_arready;

  amv_reg_slice #(
      .WIDTH(ADDR_CH_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (por_sync_n),
      .in_valid (ar_accept),
      .in_ready (ar_in_ready),
      .in_data  ({core_arid, core_araddr, core_arlen}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  assign m_axi_arsize = AMV_AXI_SIZE_32B;
  assign m_axi_arburst = AMV_AXI_BURST_INCR;

  // Read data, absorbed while the core side is closed
  assign core_rvalid = m_axi_rvalid & core_live;
  assign m_axi_rready = core_live ? core_rready : port_live;
  assign core_rid = m_axi_rid;
  assign core_rdata = m_axi_rdata;
  assign core_rresp = m_axi_rresp;
  assign core_rlast = m_axi_rlast;
  assign r_done = m_axi_rvalid & m_axi_rready & m_axi_rlast;

  // Count read bursts from acceptance to the last beat
  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      reads <= {READS_W{1'b0}};
    end else begin
      reads <= reads + {{(READS_W - 1) {1'b0}}, ar_accept} - {{(READS_W - 1) {1'b0}}, r_done};
    end
  end

  // Write address slice and burst length queue
  assign aw_open = core_live & (writes != WRITES_MAX) & wlen_in_ready;
  assign core_awready = aw_in_ready & aw_open;
  assign aw_accept = core_awvalid & core_awready;

  amv_reg_slice #(
      .WIDTH(ADDR_CH_W)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (por_sync_n),
      .in_valid (aw_accept),
      .in_ready (aw_in_ready),
      .in_data  ({core_awid, core_awaddr, core_awlen}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  assign m_axi_awsize  = AMV_AXI_SIZE_32B;
  assign m_axi_awburst = AMV_AXI_BURST_INCR;

  amv_sync_fifo #(
      .WIDTH (BURST_LEN_W),
      .DEPTH (WLEN_DEPTH),
      .ADDR_W(WLEN_ADDR_W)
  ) u_wlen (
      .clk      (clk),
      .rst_n    (por_sync_n),
      .in_valid (aw_accept),
      .in_ready (wlen_in_ready),
      .in_data  (core_awlen[BURST_LEN_W-1:0]),
      .out_valid(wlen_valid),
      .out_ready(w_accept & beat_last),
      .out_data (wlen_head),
      .level    (wlen_level)
  );

  // Write data from the core, or strobe-free beats up to WLAST once it is closed
  assign beat_last = (beat == wlen_head);
  assign core_wready = core_live & wlen_valid & w_in_ready;
  assign w_in_valid = wlen_valid & ((core_live & core_wvalid) | fill_active);
  assign w_in_data = fill_active ? {{AMV_AXI_DATA_W{1'b0}}, {AMV_AXI_STRB_W{1'b0}}, beat_last} :
                                   {core_wdata, core_wstrb, beat_last};
  assign w_accept = w_in_valid & w_in_ready;

  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      beat <= {BURST_LEN_W{1'b0}};
    end else if (w_accept) begin
      beat <= beat_last ? {BURST_LEN_W{1'b0}} : beat + 1'b1;
    end
  end

  amv_reg_slice #(
      .WIDTH(W_CH_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (por_sync_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data ({m_axi_wdata, m_axi_wstrb, w_out_last})
  );

  // Gate WLAST with the slice's valid, because the slice's data flops have no reset
  assign m_axi_wlast = w_out_valid & w_out_last;

  // Hold write data until its address has been taken by the port
  assign w_issue_allowed = (bursts_ahead != {WRITES_W{1'b0}});
  assign m_axi_wvalid = w_out_valid & w_issue_allowed;
  assign w_out_ready = m_axi_wready & w_issue_allowed;
  assign aw_issued = m_axi_awvalid & m_axi_awready;

  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      bursts_ahead <= {WRITES_W{1'b0}};
    end else begin
      bursts_ahead <= bursts_ahead + {{(WRITES_W - 1) {1'b0}}, aw_issued} -
                      {{(WRITES_W - 1) {1'b0}}, m_axi_wvalid & m_axi_wready & m_axi_wlast};
    end
  end

  // Write responses, absorbed while the core side is closed
  assign core_bvalid = m_axi_bvalid & core_live;
  assign m_axi_bready = core_live ? core_bready : port_live;
  assign core_bid = m_axi_bid;
  assign core_bresp = m_axi_bresp;
  assign b_done = m_axi_bvalid & m_axi_bready;

  // Count write bursts from acceptance to the response
  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      writes <= {WRITES_W{1'b0}};
    end else begin
      writes <= writes + {{(WRITES_W - 1) {1'b0}}, aw_accept} - {{(WRITES_W - 1) {1'b0}}, b_done};
    end
  end

  // Idle status
  assign idle_now = (reads == {READS_W{1'b0}}) & (writes == {WRITES_W{1'b0}}) &
                    (wlen_level == {(WLEN_ADDR_W + 1) {1'b0}}) & ~w_out_valid;

  always @(posedge clk or negedge por_sync_n) begin
    if (!por_sync_n) begin
      axi_idle <= 1'b0;
    end else begin
      axi_idle <= idle_now;
    end
  end

endmodule
