// AXI write arbiter
module amv_axi_wr_arb (
    clk,
    rst_n,
    cl_awvalid,
    cl_awready,
    cl_awaddr,
    cl_awlen,
    cl_wvalid,
    cl_wready,
    cl_wdata,
    cl_wstrb,
    cl_bvalid,
    cl_bresp,
    cl_error,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp
);

  `include "amv_axi.vh"

  parameter integer CLIENTS = AMV_WR_CLIENTS;
  parameter integer ORDER_DEPTH = 4;
  parameter integer ORDER_ADDR_W = 2;

  localparam integer BEAT_SHIFT = 5;
  localparam integer PAGE_BITS = 12;
  localparam integer PAGE_BEAT_W = PAGE_BITS - BEAT_SHIFT;
  localparam integer BURST_LEN_W = 4;
  localparam integer ORDER_W = AMV_AXI_ID_W + BURST_LEN_W;

  input wire clk;
  input wire rst_n;

  // Clients
  input wire [CLIENTS-1:0] cl_awvalid;
  output wire [CLIENTS-1:0] cl_awready;
  input wire [CLIENTS*AMV_AXI_ADDR_W-1:0] cl_awaddr;
  input wire [CLIENTS*AMV_AXI_LEN_W-1:0] cl_awlen;
  input wire [CLIENTS-1:0] cl_wvalid;
  output wire [CLIENTS-1:0] cl_wready;
  input wire [CLIENTS*AMV_AXI_DATA_W-1:0] cl_wdata;
  input wire [CLIENTS*AMV_AXI_STRB_W-1:0] cl_wstrb;
  output reg [CLIENTS-1:0] cl_bvalid;
  output reg [1:0] cl_bresp;
  output reg [CLIENTS-1:0] cl_error;

  // Memory side
  output reg m_awvalid;
  input wire m_awready;
  output reg [AMV_AXI_ID_W-1:0] m_awid;
  output reg [AMV_AXI_ADDR_W-1:0] m_awaddr;
  output reg [AMV_AXI_LEN_W-1:0] m_awlen;
  output reg m_wvalid;
  input wire m_wready;
  output reg [AMV_AXI_DATA_W-1:0] m_wdata;
  output reg [AMV_AXI_STRB_W-1:0] m_wstrb;
  output reg m_wlast;
  input wire m_bvalid;
  output wire m_bready;
  input wire [AMV_AXI_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;

  wire [CLIENTS-1:0] legal;
  wire [CLIENTS-1:0] request;
  reg [CLIENTS-1:0] grant;
  reg [AMV_AXI_ID_W-1:0] grant_id;
  reg [AMV_AXI_ADDR_W-1:0] grant_addr;
  reg [AMV_AXI_LEN_W-1:0] grant_len;
  wire aw_free;
  wire aw_take;
  reg run;
  integer k;

  wire order_in_ready;
  wire order_valid;
  wire order_pop;
  wire [ORDER_W-1:0] order_data;
  wire [AMV_AXI_ID_W-1:0] head_id;
  wire [BURST_LEN_W-1:0] head_len;
  reg [BURST_LEN_W-1:0] beat;
  wire head_last;
  reg [CLIENTS-1:0] head_select;
  reg sel_wvalid;
  reg [AMV_AXI_DATA_W-1:0] sel_wdata;
  reg [AMV_AXI_STRB_W-1:0] sel_wstrb;
  wire w_free;
  wire w_take;

  // Check each request for a legal burst
  genvar i;
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_check
      wire [PAGE_BITS-1:0] offset = cl_awaddr[i*AMV_AXI_ADDR_W+:PAGE_BITS];
      wire [AMV_AXI_LEN_W-1:0] len = cl_awlen[i*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      wire [PAGE_BEAT_W:0] end_beat = {1'b0, offset[PAGE_BITS-1:BEAT_SHIFT]} +
                                      {{(PAGE_BEAT_W - BURST_LEN_W + 1) {1'b0}}, len[BURST_LEN_W-1:0]};
      assign legal[i] = (offset[BEAT_SHIFT-1:0] == {BEAT_SHIFT{1'b0}}) &
                        (len[AMV_AXI_LEN_W-1:BURST_LEN_W] == {(AMV_AXI_LEN_W - BURST_LEN_W) {1'b0}}) &
                        ~end_beat[PAGE_BEAT_W];
    end
  endgenerate

  assign request = cl_awvalid & legal;

  // Pick the lowest client number
  always @(*) begin
    grant = {CLIENTS{1'b0}};
    for (k = CLIENTS - 1; k >= 0; k = k - 1) begin
      if (request[k]) begin
        grant = {CLIENTS{1'b0}};
        grant[k] = 1'b1;
      end
    end
  end

  // Select the granted request
  always @(*) begin
    grant_id   = {AMV_AXI_ID_W{1'b0}};
    grant_addr = {AMV_AXI_ADDR_W{1'b0}};
    grant_len  = {AMV_AXI_LEN_W{1'b0}};
    for (k = 0; k < CLIENTS; k = k + 1) begin
      if (grant[k]) begin
        grant_id   = grant_id | k[AMV_AXI_ID_W-1:0];
        grant_addr = grant_addr | cl_awaddr[k*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        grant_len  = grant_len | cl_awlen[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      end
    end
  end

  // Take nothing until the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Grant only while the order queue has room for the burst
  assign aw_free = (~m_awvalid | m_awready) & order_in_ready & run;
  assign aw_take = (|request) & aw_free;
  assign cl_awready = grant & {CLIENTS{aw_free}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
    end else if (~m_awvalid | m_awready) begin
      m_awvalid <= aw_take;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      m_awid   <= grant_id;
      m_awaddr <= grant_addr;
      m_awlen  <= grant_len;
    end
  end

  // Flag illegal requests, which are never granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_error <= {CLIENTS{1'b0}};
    end else begin
      cl_error <= cl_error | (cl_awvalid & ~legal);
    end
  end

  // Queue the granted bursts in address order. Its level is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  amv_sync_fifo #(
      .WIDTH (ORDER_W),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (order_in_ready),
      .in_data  ({grant_id, grant_len[BURST_LEN_W-1:0]}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_data),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_id   = order_data[ORDER_W-1:BURST_LEN_W];
  assign head_len  = order_data[BURST_LEN_W-1:0];
  assign head_last = (beat == head_len);

  // Take data from the client at the head of the queue only
  always @(*) begin
    sel_wvalid = 1'b0;
    sel_wdata  = {AMV_AXI_DATA_W{1'b0}};
    sel_wstrb  = {AMV_AXI_STRB_W{1'b0}};
    for (k = 0; k < CLIENTS; k = k + 1) begin
      head_select[k] = order_valid & (head_id == k[AMV_AXI_ID_W-1:0]);
      if (head_select[k]) begin
        sel_wvalid = sel_wvalid | cl_wvalid[k];
        sel_wdata  = sel_wdata | cl_wdata[k*AMV_AXI_DATA_W+:AMV_AXI_DATA_W];
        sel_wstrb  = sel_wstrb | cl_wstrb[k*AMV_AXI_STRB_W+:AMV_AXI_STRB_W];
      end
    end
  end

  assign w_free = ~m_wvalid | m_wready;
  assign w_take = sel_wvalid & w_free;
  assign cl_wready = head_select & {CLIENTS{w_free}};
  assign order_pop = w_take & head_last;

  // Count beats of the head burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= {BURST_LEN_W{1'b0}};
    end else if (w_take) begin
      beat <= head_last ? {BURST_LEN_W{1'b0}} : beat + 1'b1;
    end
  end

  // Register the write data channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_wvalid <= 1'b0;
    end else if (w_free) begin
      m_wvalid <= w_take;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      m_wdata <= sel_wdata;
      m_wstrb <= sel_wstrb;
      m_wlast <= head_last;
    end
  end

  // Route write responses by ID
  assign m_bready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_bvalid <= {CLIENTS{1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        cl_bvalid[k] <= m_bvalid & (m_bid == k[AMV_AXI_ID_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (m_bvalid) begin
      cl_bresp <= m_bresp;
    end
  end

endmodule
