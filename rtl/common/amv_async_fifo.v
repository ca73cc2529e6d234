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
  wire             wr_hs_rst_n;
  wire             wr_hold_first_n;
  wire             wr_hold_n;
  wire             wr_own_up;
  wire             wr_peer_close_req;
  reg              wr_close_flag;
  reg              wr_close_ack;
  reg              wr_link_up;
  wire             wr_close_flag_next;
  wire             wr_close_ack_next;
  wire             wr_link_rst_n;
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
  wire             rd_hs_rst_n;
  wire             rd_hold_first_n;
  wire             rd_hold_n;
  wire             rd_own_up;
  wire             rd_peer_close_flag;
  wire             rd_peer_close_ack;
  reg              rd_close_req;
  reg              rd_close_wait;
  reg              rd_link_up;
  reg              rd_link_open;
  wire             rd_close_retry;
  wire             rd_close_req_next;
  wire             rd_close_wait_next;
  wire             rd_link_up_next;
  wire             rd_link_rst_n;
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

  // Either reset closes both sides, each on an edge of its own clock, so no signal that leaves
  // this FIFO toward a running side changes between that side's edges. The read side leads a
  // four-phase handshake: it raises rd_close_req, the write side closes and acknowledges while it
  // sees the request, and the read side drops the request and opens once the acknowledge has
  // fallen again. A write side reset raises wr_close_flag, which starts the handshake from the
  // read side and holds the write side closed until it sees the request. The handshake
  // registers are cleared only while both resets are asserted, so a reset of one side never
  // cuts a handshake short. That side's reset reaches them through a synchronizer, and until
  // it has done so its own hold stops the side's handshake with its own port.
  amv_reset_sync u_wr_hs_reset (
      .clk        (wr_clk),
      .rst_async_n(wr_rst_n | rd_rst_n),
      .rst_sync_n (wr_hs_rst_n)
  );

  amv_reset_sync u_rd_hs_reset (
      .clk        (rd_clk),
      .rst_async_n(wr_rst_n | rd_rst_n),
      .rst_sync_n (rd_hs_rst_n)
  );

  // Hold each side's port closed from its reset until four edges after its release, by which
  // time its handshake has closed the link
  amv_reset_sync u_wr_hold_first (
      .clk        (wr_clk),
      .rst_async_n(wr_rst_n),
      .rst_sync_n (wr_hold_first_n)
  );

  amv_reset_sync u_wr_hold (
      .clk        (wr_clk),
      .rst_async_n(wr_hold_first_n),
      .rst_sync_n (wr_hold_n)
  );

  amv_reset_sync u_rd_hold_first (
      .clk        (rd_clk),
      .rst_async_n(rd_rst_n),
      .rst_sync_n (rd_hold_first_n)
  );

  amv_reset_sync u_rd_hold (
      .clk        (rd_clk),
      .rst_async_n(rd_hold_first_n),
      .rst_sync_n (rd_hold_n)
  );

  // See each side's own reset and the other side's handshake on the side's clock
  amv_sync_2ff #(
      .WIDTH(2)
  ) u_wr_close_sync (
      .clk  (wr_clk),
      .rst_n(wr_hs_rst_n),
      .d    ({wr_hold_n, rd_close_req}),
      .q    ({wr_own_up, wr_peer_close_req})
  );

  amv_sync_2ff #(
      .WIDTH(3)
  ) u_rd_close_sync (
      .clk  (rd_clk),
      .rst_n(rd_hs_rst_n),
      .d    ({rd_hold_n, wr_close_flag, wr_close_ack}),
      .q    ({rd_own_up, rd_peer_close_flag, rd_peer_close_ack})
  );

  // Close the write side while the read side asks, and from its own reset until it has asked
  assign wr_close_ack_next = wr_peer_close_req;
  assign wr_close_flag_next = ~wr_own_up | (wr_close_flag & ~wr_peer_close_req);

  always @(posedge wr_clk or negedge wr_hs_rst_n) begin
    if (!wr_hs_rst_n) begin
      wr_close_flag <= 1'b1;
      wr_close_ack <= 1'b0;
      wr_link_up <= 1'b0;
    end else begin
      wr_close_flag <= wr_close_flag_next;
      wr_close_ack <= wr_close_ack_next;
      wr_link_up <= ~(wr_close_ack_next | wr_close_flag_next);
    end
  end

  // Ask, wait for the acknowledge to fall, and open, or ask again while either side is reset
  assign rd_close_retry = rd_peer_close_flag | ~rd_own_up;
  assign rd_close_req_next = rd_close_wait ? ~rd_peer_close_ack & rd_close_retry :
                             rd_link_up ? rd_close_retry : ~rd_peer_close_ack;
  assign rd_close_wait_next = ~rd_link_up & rd_peer_close_ack;
  assign rd_link_up_next = rd_close_wait ? ~rd_peer_close_ack & ~rd_close_retry :
                           rd_link_up & ~rd_close_retry;

  // Keep the open link in a register of its own, which only resets the link's registers
  always @(posedge rd_clk or negedge rd_hs_rst_n) begin
    if (!rd_hs_rst_n) begin
      rd_close_req <= 1'b1;
      rd_close_wait <= 1'b0;
      rd_link_up <= 1'b0;
      rd_link_open <= 1'b0;
    end else begin
      rd_close_req <= rd_close_req_next;
      rd_close_wait <= rd_close_wait_next;
      rd_link_up <= rd_link_up_next;
      rd_link_open <= rd_link_up_next;
    end
  end

  assign wr_link_rst_n = wr_link_up;
  assign rd_link_rst_n = rd_link_open;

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
  assign wr_ready = wr_run & ~wr_full & wr_hold_n;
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

  // Read side. Stop presenting as soon as a write side reset is seen, from the flops that close
  // the read side an edge later. The write pointer crosses in one flop more than the flag, so a
  // cleared write pointer never meets a running read side.
  assign rd_run = rd_cleared & ~rd_peer_close_flag;
  assign rd_empty = (rd_gray == rd_wr_gray);
  assign rd_valid = rd_hold_n & (rd_hold | (rd_run & ~rd_empty));
  assign rd_pop = rd_valid & rd_ready;

  // Keep a presented word until it is taken, and clear the pointer after it once the link is
  // open. The write side then waits for the acknowledge, so the pointer never steps back under
  // an open write side.
  assign rd_clear = rd_link_open & ~rd_cleared & ~(rd_valid & ~rd_ready);
  assign rd_bin_next = rd_bin + 1'b1;
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];

  // Held word, on the read reset alone
  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_hold <= 1'b0;
    end else begin
      rd_hold <= rd_valid & ~rd_ready;
    end
  end

  // Read pointer, which crosses to the write side. A read reset alone keeps it, because the write
  // side may still be open, and it is cleared on a read edge once the link has reopened.
  always @(posedge rd_clk or negedge rd_hs_rst_n) begin
    if (!rd_hs_rst_n) begin
      rd_bin <= {PTR_W{1'b0}};
      rd_gray <= {PTR_W{1'b0}};
    end else begin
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
