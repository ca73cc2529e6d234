// Source-line buffer
module amv_line_buffer #(
    parameter integer DEPTH  = 16384,
    parameter integer ADDR_W = 14
) (
    clk,
    rst_n,
    lb_in_valid,
    lb_in_ready,
    lb_in_data,
    lb_in_sof,
    lb_in_eol,
    lb_abort,
    lb_start,
    lb_stop,
    lb_out_valid,
    lb_out_ready,
    lb_out_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire lb_in_valid;
  output wire lb_in_ready;
  // Bits 31:30 of a pixel are zero by format
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_VID_DATA_W-1:0] lb_in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lb_in_sof;
  input wire lb_in_eol;
  input wire lb_abort;
  input wire lb_start;
  input wire lb_stop;
  output wire lb_out_valid;
  input wire lb_out_ready;
  output wire [AMV_VID_DATA_W-1:0] lb_out_data;

  localparam integer WORD_W = AMV_PIXEL_W + 2;
  localparam integer SOF_BIT = WORD_W - 1;
  localparam integer EOL_BIT = WORD_W - 2;

  // Two pixels share a RAM word, so that one port serves a write and a read every two pixels.
  // The top bit marks a word whose second pixel is present, because a line can end on the first.
  localparam integer PAIR_W = 2 * WORD_W + 1;
  localparam integer PAIRS = DEPTH / 2;
  localparam integer PAIR_ADDR_W = ADDR_W - 1;
  localparam integer LAST_PAIR = PAIRS - 1;
  localparam integer SECOND_BIT = PAIR_W - 1;
  localparam integer HEAD_PAIRS = 4;

  // Input side
  reg                    skip_input;
  wire                   keep;
  wire                   push;
  reg                    room;
  wire [     WORD_W-1:0] in_word;

  // Pair packer and RAM
  reg  [     WORD_W-1:0] first_word;
  reg                    first_held;
  wire                   pair_done;
  wire [     PAIR_W-1:0] pair_word;
  reg                    wr_pending;
  reg  [     PAIR_W-1:0] wr_pair;
  reg  [PAIR_ADDR_W-1:0] wr_addr;
  reg  [PAIR_ADDR_W-1:0] rd_addr;
  reg  [  PAIR_ADDR_W:0] stored;
  wire [  PAIR_ADDR_W:0] stored_next;
  reg  [  PAIR_ADDR_W:0] readable;
  wire                   ram_read;
  reg                    rd_pending;
  wire [     PAIR_W-1:0] ram_rd_data;

  // Head pairs
  reg  [     PAIR_W-1:0] head_pair           [0:HEAD_PAIRS-1];
  reg  [            1:0] head_wr_index;
  reg  [            1:0] head_rd_index;
  reg  [            2:0] head_count;
  reg                    head_second;
  wire [     PAIR_W-1:0] head_current;
  wire                   head_last;

  // Stored words
  wire                   head_valid;
  wire [     WORD_W-1:0] head_word;
  wire                   head_sof;
  wire                   head_eol;
  wire                   pop;
  reg  [       ADDR_W:0] lines_complete;
  wire [       ADDR_W:0] lines_complete_next;
  reg                    line_held;
  reg  [       ADDR_W:0] starts_held;
  wire [       ADDR_W:0] starts_held_next;
  reg                    start_behind;
  wire                   line_ready;

  // Frame position
  reg                    running;
  reg                    seeking;
  wire                   drop;
  wire                   pass;

  // Take the rest of an ended input frame without storing it, up to the next start of frame
  assign keep = ~skip_input | lb_in_sof;
  assign lb_in_ready = room | ~keep;
  assign push = lb_in_valid & keep & room;
  assign in_word = {lb_in_sof, lb_in_eol, lb_in_data[AMV_PIXEL_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_input <= 1'b0;
    end else if (lb_in_valid && lb_in_ready && lb_in_sof) begin
      skip_input <= 1'b0;
    end else if (lb_abort) begin
      skip_input <= 1'b1;
    end
  end

  // Pack the pixels in pairs, closing a pair early at the end of a line so that a whole line is
  // stored once its last pixel is taken
  assign pair_done = push & (first_held | lb_in_eol);
  assign pair_word = first_held ? {1'b1, in_word, first_word} : {1'b0, {WORD_W{1'b0}}, in_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_held <= 1'b0;
    end else if (push) begin
      first_held <= ~first_held & ~lb_in_eol;
    end
  end

  always @(posedge clk) begin
    if (push && !first_held) begin
      first_word <= in_word;
    end
    if (pair_done) begin
      wr_pair <= pair_word;
    end
  end

  // Write each pair in the cycle after it closes. A write takes the port, and the read waits.
  assign ram_read = (readable != {(PAIR_ADDR_W + 1) {1'b0}}) & ~wr_pending &
      (({1'b0, head_count} + {3'b000, rd_pending}) < HEAD_PAIRS[3:0]);

  amv_ram_1rw #(
      .WIDTH (PAIR_W),
      .DEPTH (PAIRS),
      .ADDR_W(PAIR_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .en     (wr_pending | ram_read),
      .wr_en  (wr_pending),
      .addr   (wr_pending ? wr_addr : rd_addr),
      .wr_data(wr_pair),
      .rd_data(ram_rd_data)
  );

  // Count the pairs held in the RAM or waiting to be written. Ready is a flop so that it stays
  // low in reset.
  assign stored_next = stored + {{PAIR_ADDR_W{1'b0}}, pair_done} - {{PAIR_ADDR_W{1'b0}}, ram_read};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= {(PAIR_ADDR_W + 1) {1'b0}};
      room <= 1'b0;
      readable <= {(PAIR_ADDR_W + 1) {1'b0}};
      wr_pending <= 1'b0;
      rd_pending <= 1'b0;
      wr_addr <= {PAIR_ADDR_W{1'b0}};
      rd_addr <= {PAIR_ADDR_W{1'b0}};
    end else begin
      stored <= stored_next;
      room <= stored_next < PAIRS[PAIR_ADDR_W:0];
      readable <= readable + {{PAIR_ADDR_W{1'b0}}, wr_pending} - {{PAIR_ADDR_W{1'b0}}, ram_read};
      wr_pending <= pair_done;
      rd_pending <= ram_read;
      if (wr_pending) begin
        wr_addr <= (wr_addr == LAST_PAIR[PAIR_ADDR_W-1:0]) ? {PAIR_ADDR_W{1'b0}} : wr_addr + 1'b1;
      end
      if (ram_read) begin
        rd_addr <= (rd_addr == LAST_PAIR[PAIR_ADDR_W-1:0]) ? {PAIR_ADDR_W{1'b0}} : rd_addr + 1'b1;
      end
    end
  end

  // Queue the pairs read from the RAM and hand out one pixel at a time
  assign head_current = head_pair[head_rd_index];
  assign head_valid = (head_count != 3'd0);
  assign head_word = head_second ? head_current[2*WORD_W-1:WORD_W] : head_current[WORD_W-1:0];
  assign head_last = head_second | ~head_current[SECOND_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wr_index <= 2'd0;
      head_rd_index <= 2'd0;
      head_count <= 3'd0;
      head_second <= 1'b0;
    end else begin
      head_count <= head_count + {2'b00, rd_pending} - {2'b00, pop & head_last};
      if (rd_pending) begin
        head_wr_index <= head_wr_index + 2'd1;
      end
      if (pop) begin
        head_second <= ~head_last;
        if (head_last) begin
          head_rd_index <= head_rd_index + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pending) begin
      head_pair[head_wr_index] <= ram_rd_data;
    end
  end

  // Count the complete lines held, so that only whole lines leave. The nonzero flag is a flop to
  // keep the count off the path through the warp interpolation's ready.
  assign head_sof = head_word[SOF_BIT];
  assign head_eol = head_word[EOL_BIT];
  assign line_ready = head_valid & line_held;
  assign lines_complete_next = lines_complete + {{ADDR_W{1'b0}}, push & lb_in_eol} -
      {{ADDR_W{1'b0}}, pop & head_eol};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_complete <= {(ADDR_W + 1) {1'b0}};
      line_held <= 1'b0;
    end else begin
      lines_complete <= lines_complete_next;
      line_held <= lines_complete_next != {(ADDR_W + 1) {1'b0}};
    end
  end

  // Count the starts of frame held. A start with a later one behind it begins a frame that ended
  // early and is not rendered, and an early end in its first line leaves it without a whole line.
  assign starts_held_next = starts_held + {{ADDR_W{1'b0}}, push & lb_in_sof} -
      {{ADDR_W{1'b0}}, pop & head_sof};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_held  <= {(ADDR_W + 1) {1'b0}};
      start_behind <= 1'b0;
    end else begin
      starts_held  <= starts_held_next;
      start_behind <= starts_held_next > {{ADDR_W{1'b0}}, 1'b1};
    end
  end

  // Drop words up to the start of the rendered frame, then pass that frame and stop at the next start
  assign drop = line_ready & (~head_sof | start_behind) & (seeking | ~running);
  assign pass = line_ready & running & (seeking ? (head_sof & ~start_behind) : ~head_sof);
  assign pop  = drop | (pass & lb_out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      seeking <= 1'b0;
    end else if (lb_stop) begin
      running <= 1'b0;
      seeking <= 1'b0;
    end else if (lb_start) begin
      running <= 1'b1;
      seeking <= 1'b1;
    end else if (pass && lb_out_ready) begin
      seeking <= 1'b0;
    end
  end

  assign lb_out_valid = pass;
  assign lb_out_data  = {{(AMV_VID_DATA_W - AMV_PIXEL_W) {1'b0}}, head_word[AMV_PIXEL_W-1:0]};

endmodule
