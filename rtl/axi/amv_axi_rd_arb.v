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
    illegal_valid,
    illegal_client,
    illegal_check,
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
  localparam integer END_BEAT_W = PAGE_BEAT_W + 2;
  localparam [END_BEAT_W-1:0] PAGE_LAST_BEAT = (1 << PAGE_BEAT_W) - 1;
  localparam integer BURST_LEN_W = 4;
  // Open bursts of one client: 63 in the guard and one in the output register
  localparam integer OPEN_W = 7;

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

  // Illegal request report
  output reg illegal_valid;
  output reg [AMV_AXI_ID_W-1:0] illegal_client;
  output reg [AMV_AXI_CHECK_W-1:0] illegal_check;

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

  wire [CLIENTS*AMV_AXI_CHECK_W-1:0] check;
  wire [CLIENTS-1:0] request;
  reg [CLIENTS-1:0] grant;
  reg [AMV_AXI_ID_W-1:0] grant_id;
  reg [AMV_AXI_ADDR_W-1:0] grant_addr;
  reg [AMV_AXI_LEN_W-1:0] grant_len;
  reg [AMV_AXI_CHECK_W-1:0] grant_check;
  wire grant_illegal;
  wire out_free;
  wire take;
  wire take_legal;
  wire take_illegal;
  wire beat_in;
  wire last_in;
  reg run;
  integer k;

  // Per-client state of illegal requests
  reg [CLIENTS-1:0] held_q;
  reg [CLIENTS*AMV_AXI_LEN_W-1:0] held_len_q;
  reg [CLIENTS*OPEN_W-1:0] open_q;
  wire [CLIENTS-1:0] open_none;
  wire [CLIENTS-1:0] answer_ready;
  reg [CLIENTS-1:0] answer_pick;
  reg [AMV_AXI_ID_W-1:0] answer_pick_id;
  reg [AMV_AXI_LEN_W-1:0] answer_pick_len;
  reg answer_q;
  reg [AMV_AXI_ID_W-1:0] answer_client_q;
  reg [AMV_AXI_LEN_W-1:0] answer_left_q;
  wire answer_last;

  // Check each request for a legal burst
  genvar i;
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_check
      wire [PAGE_BITS-1:0] offset = cl_araddr[i*AMV_AXI_ADDR_W+:PAGE_BITS];
      wire [AMV_AXI_LEN_W-1:0] len = cl_arlen[i*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      wire [END_BEAT_W-1:0] end_beat = {2'b00, offset[PAGE_BITS-1:BEAT_SHIFT]} + {1'b0, len};

      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_ALIGN_BIT] = |offset[BEAT_SHIFT-1:0];
      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_LEN_BIT]   = |len[AMV_AXI_LEN_W-1:BURST_LEN_W];
      assign check[i*AMV_AXI_CHECK_W+AMV_AXI_CHECK_PAGE_BIT]  = (end_beat > PAGE_LAST_BEAT);
    end
  endgenerate

  // A client with an illegal request still unanswered waits
  assign request = cl_arvalid & ~held_q;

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
        grant_addr = grant_addr | cl_araddr[k*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W];
        grant_len = grant_len | cl_arlen[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
        grant_check = grant_check | check[k*AMV_AXI_CHECK_W+:AMV_AXI_CHECK_W];
      end
    end
  end

  assign grant_illegal = |grant_check;
  assign out_free = (~m_arvalid | m_arready) & run;
  assign take = (|request) & out_free;
  assign take_legal = take & ~grant_illegal;
  assign take_illegal = take & grant_illegal;
  assign cl_arready = grant & {CLIENTS{out_free}};

  // Take nothing until the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Register the address channel; an illegal request never reaches it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arvalid <= 1'b0;
    end else if (~m_arvalid | m_arready) begin
      m_arvalid <= take_legal;
    end
  end

  always @(posedge clk) begin
    if (take_legal) begin
      m_arid   <= grant_id;
      m_araddr <= grant_addr;
      m_arlen  <= grant_len;
    end
  end

  // Report an illegal request in the cycle after it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_valid  <= 1'b0;
      illegal_client <= {AMV_AXI_ID_W{1'b0}};
      illegal_check  <= {AMV_AXI_CHECK_W{1'b0}};
    end else begin
      illegal_valid <= take_illegal;
      if (take_illegal) begin
        illegal_client <= grant_id;
        illegal_check  <= grant_check;
      end
    end
  end

  // Read beats taken from memory; a local answer holds R for its beats
  assign beat_in  = m_rvalid & m_rready;
  assign last_in  = beat_in & m_rlast;
  assign m_rready = ~answer_q;

  // Count each client's open bursts, from grant to last beat
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_open
      localparam [AMV_AXI_ID_W-1:0] ID = i;
      wire up = take_legal & grant[i];
      wire down = last_in & (m_rid == ID);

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

  // Hold each illegal request until its answer has been sent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {CLIENTS{1'b0}};
      held_len_q <= {(CLIENTS * AMV_AXI_LEN_W) {1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        if (take_illegal && grant[k]) begin
          held_q[k] <= 1'b1;
          held_len_q[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W] <= grant_len;
        end else if (answer_q && answer_last && answer_client_q == k[AMV_AXI_ID_W-1:0]) begin
          held_q[k] <= 1'b0;
        end
      end
    end
  end

  // Answer a held request once the client's earlier bursts have all returned
  assign answer_ready = held_q & open_none;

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
    answer_pick_id  = {AMV_AXI_ID_W{1'b0}};
    answer_pick_len = {AMV_AXI_LEN_W{1'b0}};
    for (k = 0; k < CLIENTS; k = k + 1) begin
      if (answer_pick[k]) begin
        answer_pick_id  = answer_pick_id | k[AMV_AXI_ID_W-1:0];
        answer_pick_len = answer_pick_len | held_len_q[k*AMV_AXI_LEN_W+:AMV_AXI_LEN_W];
      end
    end
  end

  assign answer_last = (answer_left_q == {AMV_AXI_LEN_W{1'b0}});

  // Send len + 1 error beats, one a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
      answer_client_q <= {AMV_AXI_ID_W{1'b0}};
      answer_left_q <= {AMV_AXI_LEN_W{1'b0}};
    end else if (!answer_q) begin
      answer_q <= |answer_ready;
      answer_client_q <= answer_pick_id;
      answer_left_q <= answer_pick_len;
    end else begin
      answer_q <= ~answer_last;
      answer_left_q <= answer_left_q - 1'b1;
    end
  end

  // Route read beats by ID, and local error beats to their client
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_rvalid <= {CLIENTS{1'b0}};
    end else begin
      for (k = 0; k < CLIENTS; k = k + 1) begin
        cl_rvalid[k] <= (beat_in & (m_rid == k[AMV_AXI_ID_W-1:0])) |
                        (answer_q & (answer_client_q == k[AMV_AXI_ID_W-1:0]));
      end
    end
  end

  always @(posedge clk) begin
    if (answer_q) begin
      cl_rdata <= {AMV_AXI_DATA_W{1'b0}};
      cl_rresp <= AMV_AXI_RESP_SLVERR;
      cl_rlast <= answer_last;
    end else if (m_rvalid) begin
      cl_rdata <= m_rdata;
      cl_rresp <= m_rresp;
      cl_rlast <= m_rlast;
    end
  end

endmodule
