// Synchronous FIFO
module amv_sync_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [ ADDR_W:0] level
);

  localparam integer LAST_ADDR = DEPTH - 1;
  localparam integer FULL_LEVEL = DEPTH;

  reg  [  ADDR_W:0] count;
  wire [  ADDR_W:0] count_next;
  reg               room;
  reg  [  ADDR_W:0] ram_count;
  reg  [ADDR_W-1:0] wr_addr;
  reg  [ADDR_W-1:0] rd_addr;
  reg               rd_pending;
  reg  [ WIDTH-1:0] head_data   [0:1];
  reg               head_first;
  reg  [       1:0] head_count;

  wire              push;
  wire              pop;
  wire              head_room;
  wire              bypass;
  wire              ram_write;
  wire              ram_read;
  wire [ WIDTH-1:0] ram_rd_data;
  wire              free_slot;
  wire              bypass_slot;

  assign push = in_valid & in_ready;
  assign pop = out_valid & out_ready;

  // Fill the head buffer straight from the input when nothing older waits in the
  // RAM. A word can arrive from the RAM and from the input in the same cycle.
  assign head_room = ({1'b0, head_count} + {2'b00, rd_pending}) < (3'd2 + {2'b00, pop});
  assign bypass = push & (ram_count == {(ADDR_W + 1) {1'b0}}) & head_room;
  assign ram_write = push & ~bypass;

  // Read ahead while the head buffer and the read in flight leave a free slot
  assign ram_read = (ram_count != {(ADDR_W + 1) {1'b0}}) & head_room;

  amv_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_addr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  // Occupancy and RAM pointers. Ready is a flop so that it stays low in reset.
  assign count_next = count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {(ADDR_W + 1) {1'b0}};
      room <= 1'b0;
      ram_count <= {(ADDR_W + 1) {1'b0}};
      wr_addr <= {ADDR_W{1'b0}};
      rd_addr <= {ADDR_W{1'b0}};
      rd_pending <= 1'b0;
    end else begin
      count <= count_next;
      room <= (count_next != FULL_LEVEL[ADDR_W:0]);
      ram_count <= ram_count + {{ADDR_W{1'b0}}, ram_write} - {{ADDR_W{1'b0}}, ram_read};
      rd_pending <= ram_read;
      if (ram_write) begin
        wr_addr <= (wr_addr == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : wr_addr + 1'b1;
      end
      if (ram_read) begin
        rd_addr <= (rd_addr == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : rd_addr + 1'b1;
      end
    end
  end

  // Head buffer of two words
  assign free_slot   = head_first ^ pop ^ ((head_count - {1'b0, pop}) == 2'd1);
  assign bypass_slot = free_slot ^ rd_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first <= 1'b0;
      head_count <= 2'd0;
    end else begin
      head_count <= head_count + {1'b0, rd_pending} + {1'b0, bypass} - {1'b0, pop};
      if (pop) begin
        head_first <= ~head_first;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pending) begin
      head_data[free_slot] <= ram_rd_data;
    end
    if (bypass) begin
      head_data[bypass_slot] <= in_data;
    end
  end

  assign in_ready = room;
  assign out_valid = (head_count != 2'd0);
  assign out_data = head_data[head_first];
  assign level = count;

endmodule
