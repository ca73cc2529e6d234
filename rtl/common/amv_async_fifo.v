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

  // Link states of the reset handshake
  localparam [1:0] LINK_WAIT = 2'b00;
  localparam [1:0] LINK_ACK = 2'b01;
  localparam [1:0] LINK_UP = 2'b11;

  // Write side state
  reg  [      1:0] wr_link;
  wire             wr_link_rst_n;
  wire             wr_req_seen;
  reg  [PTR_W-1:0] wr_bin;
  reg  [PTR_W-1:0] wr_gray;
  reg  [PTR_W-1:0] wr_rd_gray;
  reg              wr_open;
  wire [PTR_W-1:0] wr_rd_gray_meta;
  wire             wr_peer_ack;
  wire             wr_run;
  wire             wr_full;
  wire             wr_push;
  wire [PTR_W-1:0] wr_bin_next;

  // Read side state
  reg              rd_req;
  reg              rd_link_up;
  wire             rd_link_rst_n;
  wire [      1:0] rd_wr_link;
  reg  [PTR_W-1:0] rd_bin;
  reg  [PTR_W-1:0] rd_gray;
  reg  [PTR_W-1:0] rd_wr_gray;
  reg              rd_cleared;
  reg              rd_ack;
  reg              rd_hold;
  wire             rd_clear;
  wire [PTR_W-1:0] rd_wr_gray_meta;
  wire             rd_run;
  wire             rd_empty;
  wire             rd_pop;
  wire [PTR_W-1:0] rd_bin_next;

  // Either reset closes both sides through a four-phase handshake. Each side's own reset clears
  // its link at once, and the other side follows on an edge of its own clock, so no signal that
  // leaves this FIFO toward a running side changes between that side's clock edges. The read
  // side asks (rd_req) and the write side answers that it has cleared (LINK_ACK), then both
  // rise again in turn. The write state changes one bit at a time except at its own reset, and
  // the read side takes any state but LINK_UP as the write side being down.
  amv_sync_2ff #(
      .WIDTH(1)
  ) u_wr_req_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_req),
      .q    (wr_req_seen)
  );

  amv_sync_2ff #(
      .WIDTH(2)
  ) u_rd_link_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_link),
      .q    (rd_wr_link)
  );

  // Clear the write side while the read side asks, and rise once it stops asking
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_link <= LINK_WAIT;
    end else if (wr_req_seen) begin
      wr_link <= LINK_ACK;
    end else if (wr_link == LINK_ACK) begin
      wr_link <= LINK_UP;
    end
  end

  // Ask after a reset of either side, stop once the write side has cleared, and run once it is up
  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_req <= 1'b1;
      rd_link_up <= 1'b0;
    end else if (rd_req) begin
      rd_req <= rd_wr_link != LINK_ACK;
    end else if (rd_link_up) begin
      rd_req <= rd_wr_link != LINK_UP;
      rd_link_up <= rd_wr_link == LINK_UP;
    end else begin
      rd_req <= ~rd_wr_link[0];
      rd_link_up <= rd_wr_link == LINK_UP;
    end
  end

  assign wr_link_rst_n = wr_link[1];
  assign rd_link_rst_n = rd_link_up;

  // Cross the read side acknowledge
  amv_sync_2ff #(
      .WIDTH(1)
  ) u_wr_ack_sync (
      .clk  (wr_clk),
      .rst_n(wr_link_rst_n),
      .d    (rd_ack),
      .q    (wr_peer_ack)
  );

  // Cross the pointers in three flops
  amv_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_link_rst_n),
      .d    (rd_gray),
      .q    (wr_rd_gray_meta)
  );

  amv_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_link_rst_n),
      .d    (wr_gray),
      .q    (rd_wr_gray_meta)
  );

  // Write side
  assign wr_run = wr_open;
  assign wr_full = (wr_gray == {~wr_rd_gray[PTR_W-1:PTR_W-2], wr_rd_gray[PTR_W-3:0]});
  assign wr_ready = wr_run & ~wr_full;
  assign wr_push = wr_valid & wr_ready;
  assign wr_bin_next = wr_bin + 1'b1;

  // Open a cycle after the acknowledge arrives. The cleared read pointer then has had as
  // many write edges as the acknowledge to settle in wr_rd_gray.
  always @(posedge wr_clk or negedge wr_link_rst_n) begin
    if (!wr_link_rst_n) begin
      wr_bin <= {PTR_W{1'b0}};
      wr_gray <= {PTR_W{1'b0}};
      wr_rd_gray <= {PTR_W{1'b0}};
      wr_open <= 1'b0;
    end else begin
      wr_rd_gray <= wr_rd_gray_meta;
      wr_open <= wr_open | wr_peer_ack;
      if (wr_push) begin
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

  // Read side. Stop presenting as soon as the write side is seen down, from the same flops that
  // take the read side down an edge later. The write pointer crosses in one flop more than the
  // link state, so a cleared write pointer never meets a running read side.
  assign rd_run = rd_cleared & (rd_wr_link == LINK_UP);
  assign rd_empty = (rd_gray == rd_wr_gray);
  assign rd_valid = rd_hold | (rd_run & ~rd_empty);
  assign rd_pop = rd_valid & rd_ready;

  // Keep a presented word until it is taken, and clear the pointer after it
  assign rd_clear = ~rd_cleared & ~(rd_valid & ~rd_ready);
  assign rd_bin_next = rd_bin + 1'b1;
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];

  // Read pointer and held word, on the read reset alone
  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin <= {PTR_W{1'b0}};
      rd_gray <= {PTR_W{1'b0}};
      rd_hold <= 1'b0;
    end else begin
      rd_hold <= rd_valid & ~rd_ready;
      if (rd_clear) begin
        rd_bin  <= {PTR_W{1'b0}};
        rd_gray <= {PTR_W{1'b0}};
      end else if (rd_pop) begin
        rd_bin  <= rd_bin_next;
        rd_gray <= rd_bin_next ^ (rd_bin_next >> 1);
      end
    end
  end

  // Acknowledge a cycle after the clear, so that the pointer crosses first
  always @(posedge rd_clk or negedge rd_link_rst_n) begin
    if (!rd_link_rst_n) begin
      rd_wr_gray <= {PTR_W{1'b0}};
      rd_cleared <= 1'b0;
      rd_ack <= 1'b0;
    end else begin
      rd_wr_gray <= rd_wr_gray_meta;
      rd_cleared <= rd_cleared | rd_clear;
      rd_ack <= rd_cleared;
    end
  end

endmodule
