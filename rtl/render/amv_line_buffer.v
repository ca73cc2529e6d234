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

  // Input side
  reg               skip_input;
  wire              keep;
  wire              push;
  wire              fifo_in_ready;

  // Stored words
  wire              head_valid;
  wire [WORD_W-1:0] head_word;
  wire              head_sof;
  wire              head_eol;
  wire              pop;
  reg  [  ADDR_W:0] lines_complete;
  wire [  ADDR_W:0] lines_complete_next;
  reg               line_held;
  reg  [  ADDR_W:0] starts_held;
  wire [  ADDR_W:0] starts_held_next;
  reg               start_behind;
  wire              line_ready;

  // Frame position
  reg               running;
  reg               seeking;
  wire              drop;
  wire              pass;

  // Take the rest of an ended input frame without storing it, up to the next start of frame
  assign keep = ~skip_input | lb_in_sof;
  assign lb_in_ready = fifo_in_ready | ~keep;
  assign push = lb_in_valid & keep & fifo_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_input <= 1'b0;
    end else if (lb_in_valid && lb_in_ready && lb_in_sof) begin
      skip_input <= 1'b0;
    end else if (lb_abort) begin
      skip_input <= 1'b1;
    end
  end

  amv_sync_fifo #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lb_in_valid & keep),
      .in_ready (fifo_in_ready),
      .in_data  ({lb_in_sof, lb_in_eol, lb_in_data[AMV_PIXEL_W-1:0]}),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_word),
      .level    ()
  );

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
