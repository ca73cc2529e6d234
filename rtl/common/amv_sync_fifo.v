// Synchronous FIFO
module amv_sync_fifo #(
    parameter integer WIDTH    = 32,
    parameter integer DEPTH    = 16,
    parameter integer ADDR_W   = 4,
    // Nonzero: the RAM enables are formed from registers alone, for a reader
    // whose out_ready settles late in the cycle. The head buffer then holds
    // three words, which keeps one word a cycle without the pop's credit.
    parameter integer LATE_POP = 0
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
  reg  [       1:0] head_count;

  wire              push;
  wire              pop;
  wire              head_room;
  wire              bypass;
  wire              ram_write;
  wire              ram_read;
  wire [ WIDTH-1:0] ram_rd_data;
  wire [ WIDTH-1:0] head_word;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // Fill the head buffer straight from the input when nothing older waits in the
  // RAM. A word can arrive from the RAM and from the input in the same cycle.
  generate
    if (LATE_POP != 0) begin : g_room_late
      assign head_room = ({1'b0, head_count} + {2'b00, rd_pending}) < 3'd3;
    end else begin : g_room_pop
      assign head_room = ({1'b0, head_count} + {2'b00, rd_pending}) < (3'd2 + {2'b00, pop});
    end
  endgenerate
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
      head_count <= 2'd0;
    end else begin
      count <= count_next;
      room <= (count_next != FULL_LEVEL[ADDR_W:0]);
      ram_count <= ram_count + {{ADDR_W{1'b0}}, ram_write} - {{ADDR_W{1'b0}}, ram_read};
      rd_pending <= ram_read;
      head_count <= head_count + {1'b0, rd_pending} + {1'b0, bypass} - {1'b0, pop};
      if (ram_write) begin
        wr_addr <= (wr_addr == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : wr_addr + 1'b1;
      end
      if (ram_read) begin
        rd_addr <= (rd_addr == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : rd_addr + 1'b1;
      end
    end
  end

  generate
    if (LATE_POP != 0) begin : g_head_three
      reg  [WIDTH-1:0] head_data   [0:2];
      reg  [      1:0] head_first;
      reg  [      1:0] head_tail;
      wire [      1:0] after_tail;
      wire [      1:0] bypass_slot;

      // Head buffer of three words, a ring from head_first to head_tail
      assign after_tail  = (head_tail == 2'd2) ? 2'd0 : head_tail + 2'd1;
      assign bypass_slot = rd_pending ? after_tail : head_tail;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_first <= 2'd0;
          head_tail  <= 2'd0;
        end else begin
          if (pop) begin
            head_first <= (head_first == 2'd2) ? 2'd0 : head_first + 2'd1;
          end
          if (rd_pending && bypass) begin
            head_tail <= (after_tail == 2'd2) ? 2'd0 : after_tail + 2'd1;
          end else if (rd_pending || bypass) begin
            head_tail <= after_tail;
          end
        end
      end

      always @(posedge clk) begin
        if (rd_pending) begin
          head_data[head_tail] <= ram_rd_data;
        end
        if (bypass) begin
          head_data[bypass_slot] <= in_data;
        end
      end

      // Slot 3 is never reached
      assign head_word = (head_first == 2'd0) ? head_data[0] :
          (head_first == 2'd1) ? head_data[1] : head_data[2];
    end else begin : g_head_two
      reg  [WIDTH-1:0] head_data   [0:1];
      reg              head_first;
      wire             free_slot;
      wire             bypass_slot;

      // Head buffer of two words
      assign free_slot   = head_first ^ pop ^ ((head_count - {1'b0, pop}) == 2'd1);
      assign bypass_slot = free_slot ^ rd_pending;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_first <= 1'b0;
        end else if (pop) begin
          head_first <= ~head_first;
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

      assign head_word = head_data[head_first];
    end
  endgenerate

  assign in_ready = room;
  assign out_valid = (head_count != 2'd0);
  assign out_data = head_word;
  assign level = count;

endmodule
