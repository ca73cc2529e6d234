// AXI4 master port checker
module amv_axi_checker #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int STRB_W = 32,
    parameter int LEN_W  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              arvalid,
    input logic              arready,
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [ LEN_W-1:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              rvalid,
    input logic              rready,
    input logic [  ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,
    input logic              awvalid,
    input logic              awready,
    input logic [  ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [ LEN_W-1:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              bready,
    input logic [  ID_W-1:0] bid,
    input logic [       1:0] bresp
);

  localparam int IDS = 1 << ID_W;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'd1;

  // Address channel rules
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> amv_axi_rules::burst_legal(
      64'(araddr), 8'(arlen)
  ) && arsize == SIZE_32B && arburst == BURST_INCR)
  else $error("%m: illegal read burst addr %h len %0d", araddr, arlen);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> amv_axi_rules::burst_legal(
      64'(awaddr), 8'(awlen)
  ) && awsize == SIZE_32B && awburst == BURST_INCR)
  else $error("%m: illegal write burst addr %h len %0d", awaddr, awlen);

  // Handshake stability on every channel
  amv_valid_ready_checker #(
      .WIDTH(ID_W + ADDR_W + LEN_W + 5)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr, arlen, arsize, arburst})
  );

  amv_valid_ready_checker #(
      .WIDTH(ID_W + ADDR_W + LEN_W + 5)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen, awsize, awburst})
  );

  amv_valid_ready_checker #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  amv_valid_ready_checker #(
      .WIDTH(ID_W + DATA_W + 3)
  ) u_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .data ({rid, rdata, rresp, rlast})
  );

  amv_valid_ready_checker #(
      .WIDTH(ID_W + 2)
  ) u_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .data ({bid, bresp})
  );

  // Track bursts per ID and write beats per burst
  int unsigned reads_open    [IDS];
  int unsigned writes_open   [IDS];
  int unsigned aw_lens       [  $];
  int unsigned w_ahead       [  $];
  int unsigned w_beats;
  int unsigned w_bursts_done;
  int unsigned b_count;
  logic        wlast_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        reads_open[id]  = 0;
        writes_open[id] = 0;
      end
      aw_lens.delete();
      w_ahead.delete();
      w_beats = 0;
      w_bursts_done = 0;
      b_count = 0;
      wlast_error = 1'b0;
    end else begin
      wlast_error = 1'b0;
      if (arvalid && arready) reads_open[arid]++;
      if (rvalid && rready && rlast) reads_open[rid]--;
      if (awvalid && awready) writes_open[awid]++;
      if (bvalid && bready) begin
        writes_open[bid]--;
        b_count++;
      end

      // Match W bursts to AW lengths in order, whichever comes first
      if (awvalid && awready) aw_lens.push_back(int'(awlen));
      if (wvalid && wready) begin
        if (wlast) begin
          w_ahead.push_back(w_beats);
          w_beats = 0;
        end else begin
          if (w_beats >= amv_axi_rules::LEN_MAX) wlast_error = 1'b1;
          w_beats++;
        end
      end
      while (aw_lens.size() > 0 && w_ahead.size() > 0) begin
        if (aw_lens[0] != w_ahead[0]) wlast_error = 1'b1;
        else w_bursts_done++;
        void'(aw_lens.pop_front());
        void'(w_ahead.pop_front());
      end
    end
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_error)
  else $error("%m: WLAST not on the last beat of its burst");

  // Responses only for open transactions
  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open[rid] != 0)
  else $error("%m: read data with ID %0d and nothing outstanding", rid);

  a_b_open :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open[bid] != 0)
  else $error("%m: write response with ID %0d and nothing outstanding", bid);

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> w_bursts_done > b_count)
  else $error("%m: write response before the burst's last data beat");

endmodule
