// Asynchronous FIFO
module amv_async_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer PTR_W = ADDR_W + 1;

  reg  [WIDTH-1:0] mem             [0:DEPTH-1];

  // Write side state
  reg  [PTR_W-1:0] wr_bin;
  reg  [PTR_W-1:0] wr_gray;
  reg  [PTR_W-1:0] wr_rd_gray;
  reg              wr_req;
  reg              wr_ack;
  wire [PTR_W-1:0] wr_rd_gray_meta;
  wire [      1:0] wr_peer;
  wire             wr_peer_req;
  wire             wr_peer_ack;
  wire             wr_run;
  wire             wr_full;
  wire             wr_push;
  wire [PTR_W-1:0] wr_bin_next;

  // Read side state
  reg  [PTR_W-1:0] rd_bin;
  reg  [PTR_W-1:0] rd_gray;
  reg  [PTR_W-1:0] rd_wr_gray;
  reg              rd_req;
  reg              rd_ack;
  reg              rd_hold;
  wire             rd_clear;
  wire [PTR_W-1:0] rd_wr_gray_meta;
  wire [      1:0] rd_peer;
  wire             rd_peer_req;
  wire             rd_peer_ack;
  wire             rd_run;
  wire             rd_empty;
  wire             rd_pop;
  wire [PTR_W-1:0] rd_bin_next;

  // Cross the reset handshake in two flops
  amv_sync_2ff #(
      .WIDTH(2)
  ) u_wr_peer_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_req, rd_ack}),
      .q    (wr_peer)
  );

  amv_sync_2ff #(
      .WIDTH(2)
  ) u_rd_peer_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({wr_req, wr_ack}),
      .q    (rd_peer)
  );

  // Cross the pointers in three flops. A reset moves a pointer in several
  // bits at once, so the request must arrive no later than that move.
  amv_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (wr_rd_gray_meta)
  );

  amv_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (rd_wr_gray_meta)
  );

  assign wr_peer_req = wr_peer[1];
  assign wr_peer_ack = wr_peer[0];
  assign rd_peer_req = rd_peer[1];
  assign rd_peer_ack = rd_peer[0];

  // Write side
  assign wr_run = ~wr_req & ~wr_ack & ~wr_peer_req & ~wr_peer_ack;
  assign wr_full = (wr_gray == {~wr_rd_gray[PTR_W-1:PTR_W-2], wr_rd_gray[PTR_W-3:0]});
  assign wr_ready = wr_run & ~wr_full;
  assign wr_push = wr_valid & wr_ready;
  assign wr_bin_next = wr_bin + 1'b1;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin <= {PTR_W{1'b0}};
      wr_gray <= {PTR_W{1'b0}};
      wr_rd_gray <= {PTR_W{1'b0}};
      wr_req <= 1'b1;
      wr_ack <= 1'b0;
    end else begin
      wr_rd_gray <= wr_rd_gray_meta;
      wr_ack <= wr_peer_req;
      if (wr_peer_ack) begin
        wr_req <= 1'b0;
      end
      if (wr_peer_req) begin
        wr_bin  <= {PTR_W{1'b0}};
        wr_gray <= {PTR_W{1'b0}};
      end else if (wr_push) begin
        wr_bin  <= wr_bin_next;
        wr_gray <= wr_bin_next ^ (wr_bin_next >> 1);
      end
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      mem[wr_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Read side
  assign rd_run = ~rd_req & ~rd_ack & ~rd_peer_req & ~rd_peer_ack;
  assign rd_empty = (rd_gray == rd_wr_gray);
  assign rd_valid = rd_hold | (rd_run & ~rd_empty);
  assign rd_pop = rd_valid & rd_ready;

  // A word already presented stays until taken, so answer the write side after it
  assign rd_clear = rd_peer_req & ~(rd_valid & ~rd_ready);
  assign rd_bin_next = rd_bin + 1'b1;
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin <= {PTR_W{1'b0}};
      rd_gray <= {PTR_W{1'b0}};
      rd_wr_gray <= {PTR_W{1'b0}};
      rd_req <= 1'b1;
      rd_ack <= 1'b0;
      rd_hold <= 1'b0;
    end else begin
      rd_wr_gray <= rd_wr_gray_meta;
      rd_ack <= rd_clear;
      rd_hold <= rd_valid & ~rd_ready;
      if (rd_peer_ack) begin
        rd_req <= 1'b0;
      end
      if (rd_clear) begin
        rd_bin  <= {PTR_W{1'b0}};
        rd_gray <= {PTR_W{1'b0}};
      end else if (rd_pop) begin
        rd_bin  <= rd_bin_next;
        rd_gray <= rd_bin_next ^ (rd_bin_next >> 1);
      end
    end
  end

endmodule
