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
    illegal_valid,
    illegal_client,
    illegal_check,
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
  localparam integer END_BEAT_W = PAGE_BEAT_W + 2;
  localparam [END_BEAT_W-1:0] PAGE_LAST_BEAT = (1 << PAGE_BEAT_W) - 1;
  localparam integer BURST_LEN_W = 4;
  localparam integer ORDER_W = 1 + AMV_AXI_ID_W + AMV_AXI_LEN_W;
  // Open bursts of one client: 63 in the guard and one in the output register
  localparam integer OPEN_W = 7;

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

  // Illegal request report
  output reg illegal_valid;
  output reg [AMV_AXI_ID_W-1:0] illegal_client;
  output reg [AMV_AXI_CHECK_W-1:0] illegal_check;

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

  wire [CLIENTS*AMV_AXI_CHECK_W-1:0] check;
  wire [CLIENTS-1:0] request;
  reg [CLIENTS-1:0] grant;
  reg [AMV_AXI_ID_W-1:0] grant_id;
  reg [AMV_AXI_ADDR_W-1:0] grant_addr;
  reg [AMV_AXI_LEN_W-1:0] grant_len;
  reg [AMV_AXI_CHECK_W-1:0] grant_check;
  wire grant_illegal;
  wire aw_free;
  wire aw_take;
  wire aw_take_legal;
  wire aw_take_illegal;
  reg run;
  integer k;

  wire order_in_ready;
  wire order_valid;
  wire order_pop;
  wire [ORDER_W-1:0] order_data;
  wire head_local;
  wire [AMV_AXI_ID_W-1:0] head_id;
  wire [AMV_AXI_LEN_W-1:0] head_len;
  reg [AMV_AXI_LEN_W-1:0] beat;
  wire head_last;
  reg [CLIENTS-1:0] head_select;
  reg sel_wvalid;
  reg [AMV_AXI_DATA_W-1:0] sel_wdata;
  reg [AMV_AXI_STRB_W-1:0] sel_wstrb;
  wire w_free;
  wire w_take;
  wire w_forward;
  wire response_in;

  // Per-client state of illegal requests
  reg [CLIENTS-1:0] held_q;
  reg [CLIENTS-1:0] held_data_q;
  reg [CLIENTS*OPEN_W-1:0] open_q;
  wire [CLIENTS-1:0] open_none;
  wire [CLIENTS-1:0] answer_ready;
  reg [CLIENTS-1:0] answer_pick;
  reg [AMV_AXI_ID_W-1:0] answer_pick_id;
  reg answer_q;
  reg [AMV_AXI_ID_W-1:0] answer_client_q;

  // Check each request for a legal burst
  genvar i;
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_check
      wire [PAGE_BITS-1:0] offset = cl_awaddr[i*AMV_AXI_ADDR_W+:PAGE_BITS];
      wire [AMV_AXI_LEN_W-1:0] len = cl_awlen[i*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      wire [END_BEAT_W-1:0] end_beat = {2'b00, offset[PAGE_BITS-1:BEAT_SHIFT]} + {1'b0, len};

      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_ALIGN_BIT] = |offset[BEAT_SHIFT-1:0];
      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_LEN_BIT]   = |len[AMV_AXI_LEN_W-1:BURST_LEN_W];
      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_PAGE_BIT]  = (end_beat > PAGE_LAST_BEAT);
    end
  endgenerate

  // A client with an illegal request still unanswered waits
  assign request = cl_awvalid & ~held_q;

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
    grant_id = {AMV_AXI_ID_W{1'b0}};
    grant_addr = {AMV_AXI_ADDR_W{1'b0}};
    grant_len = {AMV_AXI_LEN_W{1'b0}};
    grant_check = {AMV_AXI_CHECK_W{1'b0}};
    for (k = 0; k < CLIENTS; k = k + 1) begin
      if (grant[k]) begin
        grant_id = grant_id | k[AMV_AXI_ID_W-1:0];
        grant_addr = grant_addr | cl_awaddr[k*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        grant_len = grant_len | cl_awlen[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
        grant_check = grant_check | check[k*AMV_AXI_CHECK_W+:AMV_AXI_CHECK_W];
      end
    end
  end

  assign grant_illegal = |grant_check;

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
  assign aw_take_legal = aw_take & ~grant_illegal;
  assign aw_take_illegal = aw_take & grant_illegal;
  assign cl_awready = grant & {CLIENTS{aw_free}};

  // Register the address channel; an illegal request never reaches it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
    end else if (~m_awvalid | m_awready) begin
      m_awvalid <= aw_take_legal;
    end
  end

  always @(posedge clk) begin
    if (aw_take_legal) begin
      m_awid   <= grant_id;
      m_awaddr <= grant_addr;
      m_awlen  <= grant_len;
    end
  end

  // Report an illegal request in the cycle after it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_valid  <= 1'b0;
      illegal_client <= {AMV_AXI_ID_W{1'b0}};
      illegal_check  <= {AMV_AXI_CHECK_W{1'b0}};
    end else begin
      illegal_valid <= aw_take_illegal;
      if (aw_take_illegal) begin
        illegal_client <= grant_id;
        illegal_check  <= grant_check;
      end
    end
  end

  // Queue every granted burst in address order, an illegal one marked local so that its data is
  // taken from the client and dropped. The level is not needed.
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
      .in_data  ({grant_illegal, grant_id, grant_len}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_data),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_local = order_data[ORDER_W-1];
  assign head_id = order_data[AMV_AXI_ID_W+AMV_AXI_LEN_W-1:AMV_AXI_LEN_W];
  assign head_len = order_data[AMV_AXI_LEN_W-1:0];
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

  assign w_free = ~m_wvalid | m_wready | head_local;
  assign w_take = sel_wvalid & w_free;
  assign w_forward = w_take & ~head_local;
  assign cl_wready = head_select & {CLIENTS{w_free}};
  assign order_pop = w_take & head_last;

  // Count beats of the head burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= {AMV_AXI_LEN_W{1'b0}};
    end else if (w_take) begin
      beat <= head_last ? {AMV_AXI_LEN_W{1'b0}} : beat + 1'b1;
    end
  end

  // Register the write data channel, which keeps a stalled beat while local data is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_wvalid <= 1'b0;
    end else if (~m_wvalid | m_wready) begin
      m_wvalid <= w_forward;
    end
  end

  always @(posedge clk) begin
    if (w_forward) begin
      m_wdata <= sel_wdata;
      m_wstrb <= sel_wstrb;
      m_wlast <= head_last;
    end
  end

  // Responses taken from memory; a local answer holds B for its cycle
  assign response_in = m_bvalid & m_bready;
  assign m_bready = ~answer_q;

  // Count each client's open bursts, from grant to response
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_open
      localparam [AMV_AXI_ID_W-1:0] ID = i;
      wire up = aw_take_legal & grant[i];
      wire down = response_in & (m_bid == ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[i*OPEN_W+:OPEN_W] <= {OPEN_W{1'b0}};
        end else if (up & ~down) begin
          open_q[i*OPEN_W+:OPEN_W] <= open_q[i*OPEN_W+:OPEN_W] + 1'b1;
        end else if (down & ~up) begin
          open_q[i*OPEN_W+:OPEN_W] <= open_q[i*OPEN_W+:OPEN_W] - 1'b1;
        end
      end

      assign open_none[i] = (open_q[i*OPEN_W+:OPEN_W] == {OPEN_W{1'b0}});
    end
  endgenerate

  // Hold each illegal request until its response has been sent, and note when its data is in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {CLIENTS{1'b0}};
      held_data_q <= {CLIENTS{1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        if (aw_take_illegal && grant[k]) begin
          held_q[k] <= 1'b1;
        end else if (answer_q && answer_client_q == k[AMV_AXI_ID_W-1:0]) begin
          held_q[k] <= 1'b0;
        end
        if (order_pop && head_local && head_select[k]) begin
          held_data_q[k] <= 1'b1;
        end else if (answer_pick[k]) begin
          held_data_q[k] <= 1'b0;
        end
      end
    end
  end

  // Answer a held request once its data is in and the client's earlier bursts have all returned
  assign answer_ready = held_q & held_data_q & open_none;

  always @(*) begin
    answer_pick = {CLIENTS{1'b0}};
    for (k = CLIENTS - 1; k >= 0; k = k - 1) begin
      if (answer_ready[k]) begin
        answer_pick = {CLIENTS{1'b0}};
        answer_pick[k] = 1'b1;
      end
    end
  end

  always @(*) begin
    answer_pick_id = {AMV_AXI_ID_W{1'b0}};
    for (k = 0; k < CLIENTS; k = k + 1) begin
      if (answer_pick[k]) begin
        answer_pick_id = answer_pick_id | k[AMV_AXI_ID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
      answer_client_q <= {AMV_AXI_ID_W{1'b0}};
    end else begin
      answer_q <= |answer_ready;
      answer_client_q <= answer_pick_id;
    end
  end

  // Route write responses by ID, and local error responses to their client
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_bvalid <= {CLIENTS{1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        cl_bvalid[k] <= (response_in & (m_bid == k[AMV_AXI_ID_W-1:0])) |
                        (answer_q & (answer_client_q == k[AMV_AXI_ID_W-1:0]));
      end
    end
  end

  always @(posedge clk) begin
    if (answer_q) begin
      cl_bresp <= AMV_AXI_RESP_SLVERR;
    end else if (m_bvalid) begin
      cl_bresp <= m_bresp;
    end
  end

endmodule
