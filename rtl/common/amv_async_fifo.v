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

  // Either reset closes both sides
  wire             link_rst_n;
  wire             wr_link_rst_n;
  wire             rd_link_rst_n;

  // Write side state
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

  // Reset the handshake of both sides together. Every flop that carries the handshake or a
  // pointer copy clears at the same instant, so no acknowledge of an earlier reset survives.
  assign link_rst_n = wr_rst_n & rd_rst_n;

  amv_reset_sync u_wr_link_reset (
      .clk        (wr_clk),
      .rst_async_n(link_rst_n),
      .rst_sync_n (wr_link_rst_n)
  );

  amv_reset_sync u_rd_link_reset (
      .clk        (rd_clk),
      .rst_async_n(link_rst_n),
      .rst_sync_n (rd_link_rst_n)
  );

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

  // Read side
  assign rd_run = rd_cleared;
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
