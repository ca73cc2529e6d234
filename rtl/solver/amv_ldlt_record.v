// LDLT engine record buffer
module amv_ldlt_record #(
    parameter integer BAND_W = 7
) (
    clk,
    rst_n,
    clear,
    band,
    alloc,
    alloc_fill,
    slot_free,
    wr_en,
    wr_slot,
    wr_word,
    wr_data,
    wr_last,
    out_valid,
    out_ready,
    out_data,
    out_last,
    idle
);

  `include "amv_fp.vh"
  `include "amv_axi.vh"

  localparam integer SLOT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [BAND_W-1:0] band;
  // slot allocation, one per column in order
  input wire alloc;
  input wire [BAND_W-1:0] alloc_fill;
  output wire slot_free;
  // words from the engine
  input wire wr_en;
  input wire [SLOT_W-1:0] wr_slot;
  input wire [BAND_W-1:0] wr_word;
  input wire [AMV_FP_W-1:0] wr_data;
  input wire wr_last;
  // records toward memory
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_AXI_DATA_W-1:0] out_data;
  output wire out_last;
  output wire idle;

  localparam integer SLOTS = 4;
  localparam integer WORDS_PER_BEAT = 8;
  localparam integer BEATS = 14;
  localparam integer RAM_DEPTH = SLOTS * BEATS;
  localparam integer RAM_ADDR_W = 6;
  localparam integer BEAT_W = 4;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_ADDR_W = 2;
  localparam [BEAT_W-1:0] LAST_BEAT = BEATS[BEAT_W-1:0] - 1'b1;
  localparam [FIFO_ADDR_W+1:0] FIFO_ROOM = FIFO_DEPTH[FIFO_ADDR_W+1:0];
  localparam [2:0] SLOT_COUNT = SLOTS[2:0];
  localparam [RAM_ADDR_W-1:0] LAST_ADDR = RAM_DEPTH[RAM_ADDR_W-1:0] - 1'b1;

  reg  [           2:0] used;
  reg  [           1:0] alloc_slot;
  reg  [           1:0] read_slot;
  reg  [    BEAT_W-1:0] read_beat;
  reg  [RAM_ADDR_W-1:0] read_addr;
  reg  [     SLOTS-1:0] ready;
  reg  [    BAND_W-1:0] fill           [0:SLOTS-1];
  reg                   read_valid_s1;
  reg  [    BEAT_W-1:0] read_beat_s1;
  reg  [    BAND_W-1:0] read_fill_s1;

  wire                  read_issue;
  wire                  read_done;
  wire [RAM_ADDR_W-1:0] wr_addr;
  wire [         255:0] ram_data;
  wire [         255:0] beat_data;
  wire                  fifo_in_ready;
  wire [ FIFO_ADDR_W:0] fifo_level;
  wire                  fifo_out_valid;

  genvar word;

  // Eight word-wide RAMs, word w of a record in RAM w mod 8
  assign wr_addr = {wr_slot, 4'b0000} - {3'b000, wr_slot, 1'b0} + {2'b00, wr_word[BAND_W-1:3]};

  generate
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin : g_word
      localparam [2:0] WORD_INDEX = word;
      wire [BAND_W-1:0] position;

      amv_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (RAM_DEPTH),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en && (wr_word[2:0] == WORD_INDEX)),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (read_issue),
          .rd_addr(read_addr),
          .rd_data(ram_data[word*32+:32])
      );

      // Words past the column's last row are format zeros, words past the band are zero
      assign position = {read_beat_s1[BAND_W-4:0], WORD_INDEX};
      assign beat_data[word*32+:32] = (position <= read_fill_s1) ? ram_data[word*32+:32]
                                    : (position <= band) ? AMV_FP_ZERO : 32'd0;
    end
  endgenerate

  // Read a beat when the record is complete and the FIFO has room for it
  assign read_issue = ready[read_slot]
                    && (({1'b0, fifo_level} + {{(FIFO_ADDR_W + 1) {1'b0}}, read_valid_s1})
                        < FIFO_ROOM);
  assign read_done = read_issue && (read_beat == LAST_BEAT);
  assign slot_free = (used < SLOT_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= 3'd0;
      alloc_slot <= 2'd0;
      read_slot <= 2'd0;
      read_beat <= {BEAT_W{1'b0}};
      read_addr <= {RAM_ADDR_W{1'b0}};
      ready <= {SLOTS{1'b0}};
      read_valid_s1 <= 1'b0;
    end else if (clear) begin
      used <= 3'd0;
      alloc_slot <= 2'd0;
      read_slot <= 2'd0;
      read_beat <= {BEAT_W{1'b0}};
      read_addr <= {RAM_ADDR_W{1'b0}};
      ready <= {SLOTS{1'b0}};
      read_valid_s1 <= 1'b0;
    end else begin
      used <= used + {2'b00, alloc} - {2'b00, read_done};
      if (alloc) begin
        alloc_slot <= alloc_slot + 1'b1;
      end
      // Slots are read in order and lie one after another in the RAM, so the
      // address of the next beat is a count that wraps after the last slot.
      // It is kept in a register to give the RAM a flop at its address.
      if (read_issue) begin
        read_beat <= read_done ? {BEAT_W{1'b0}} : read_beat + 1'b1;
        read_addr <= (read_addr == LAST_ADDR) ? {RAM_ADDR_W{1'b0}} : read_addr + 1'b1;
      end
      if (read_done) begin
        read_slot <= read_slot + 1'b1;
      end
      if (wr_en && wr_last) begin
        ready[wr_slot] <= 1'b1;
      end
      if (read_done) begin
        ready[read_slot] <= 1'b0;
      end
      read_valid_s1 <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      fill[alloc_slot] <= alloc_fill;
    end
    if (read_issue) begin
      read_beat_s1 <= read_beat;
      read_fill_s1 <= fill[read_slot];
    end
  end

  amv_sync_fifo #(
      .WIDTH (257),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_s1),
      .in_ready (fifo_in_ready),
      .in_data  ({read_beat_s1 == LAST_BEAT, beat_data}),
      .out_valid(fifo_out_valid),
      .out_ready(out_ready),
      .out_data ({out_last, out_data}),
      .level    (fifo_level)
  );

  assign out_valid = fifo_out_valid;
  assign idle = (used == 3'd0) && !read_valid_s1 && (fifo_level == {(FIFO_ADDR_W + 1) {1'b0}});

  // Reads are issued only with room in the FIFO, so its in_ready is never needed
  wire unused_record;
  assign unused_record = fifo_in_ready;

endmodule
