// AXI read arbiter
module amv_axi_rd_arb (
    clk,
    rst_n,
    cl_arvalid,
    cl_arready,
    cl_araddr,
    cl_arlen,
    cl_rvalid,
    cl_rdata,
    cl_rresp,
    cl_rlast,
    cl_error,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast
);

  `include "amv_axi.vh"

  parameter integer CLIENTS = AMV_RD_CLIENTS;

  localparam integer BEAT_SHIFT = 5;
  localparam integer PAGE_BITS = 12;
  localparam integer PAGE_BEAT_W = PAGE_BITS - BEAT_SHIFT;
  localparam integer BURST_LEN_W = 4;

  input wire clk;
  input wire rst_n;

  // Clients
  input wire [CLIENTS-1:0] cl_arvalid;
  output wire [CLIENTS-1:0] cl_arready;
  input wire [CLIENTS*AMV_AXI_ADDR_W-1:0] cl_araddr;
  input wire [CLIENTS*AMV_AXI_LEN_W-1:0] cl_arlen;
  output reg [CLIENTS-1:0] cl_rvalid;
  output reg [AMV_AXI_DATA_W-1:0] cl_rdata;
  output reg [1:0] cl_rresp;
  output reg cl_rlast;
  output reg [CLIENTS-1:0] cl_error;

  // Memory side
  output reg m_arvalid;
  input wire m_arready;
  output reg [AMV_AXI_ID_W-1:0] m_arid;
  output reg [AMV_AXI_ADDR_W-1:0] m_araddr;
  output reg [AMV_AXI_LEN_W-1:0] m_arlen;
  input wire m_rvalid;
  output wire m_rready;
  input wire [AMV_AXI_ID_W-1:0] m_rid;
  input wire [AMV_AXI_DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;

  wire [CLIENTS-1:0] legal;
  wire [CLIENTS-1:0] request;
  reg [CLIENTS-1:0] grant;
  reg [AMV_AXI_ID_W-1:0] grant_id;
  reg [AMV_AXI_ADDR_W-1:0] grant_addr;
  reg [AMV_AXI_LEN_W-1:0] grant_len;
  wire out_free;
  wire take;
  reg run;
  integer k;

  // Check each request for a legal burst
  genvar i;
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_check
      wire [PAGE_BITS-1:0] offset = cl_araddr[i*AMV_AXI_ADDR_W+:PAGE_BITS];
      wire [AMV_AXI_LEN_W-1:0] len = cl_arlen[i*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      wire [PAGE_BEAT_W:0] end_beat = {1'b0, offset[PAGE_BITS-1:BEAT_SHIFT]} +
                                      {{(PAGE_BEAT_W - BURST_LEN_W + 1) {1'b0}}, len[BURST_LEN_W-1:0]};
      assign legal[i] = (offset[BEAT_SHIFT-1:0] == {BEAT_SHIFT{1'b0}}) &
                        (len[AMV_AXI_LEN_W-1:BURST_LEN_W] == {(AMV_AXI_LEN_W - BURST_LEN_W) {1'b0}}) &
                        ~end_beat[PAGE_BEAT_W];
    end
  endgenerate

  assign request = cl_arvalid & legal;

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
        grant_addr = grant_addr | cl_araddr[k*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        grant_len  = grant_len | cl_arlen[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      end
    end
  end

  assign out_free = (~m_arvalid | m_arready) & run;
  assign take = (|request) & out_free;
  assign cl_arready = grant & {CLIENTS{out_free}};

  // Take nothing until the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Register the address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arvalid <= 1'b0;
    end else if (~m_arvalid | m_arready) begin
      m_arvalid <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      m_arid   <= grant_id;
      m_araddr <= grant_addr;
      m_arlen  <= grant_len;
    end
  end

  // Flag illegal requests, which are never granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_error <= {CLIENTS{1'b0}};
    end else begin
      cl_error <= cl_error | (cl_arvalid & ~legal);
    end
  end

  // Route read data by ID. Every client has room for its bursts, so R is never held.
  assign m_rready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_rvalid <= {CLIENTS{1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        cl_rvalid[k] <= m_rvalid & (m_rid == k[AMV_AXI_ID_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (m_rvalid) begin
      cl_rdata <= m_rdata;
      cl_rresp <= m_rresp;
      cl_rlast <= m_rlast;
    end
  end

endmodule
