// Backward substitution
module amv_back_sub (
    clk,
    rst_n,
    start,
    aborting,
    cfg_n,
    cfg_p,
    busy,
    done,
    overflow,
    saturated,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    out_index
);

  `include "amv_sizes.vh"
  `include "amv_fp.vh"
  `include "amv_axi.vh"

  localparam integer BEATS = AMV_LY_RECORD_BEATS;
  localparam integer BEAT_W = AMV_AXI_DATA_W;
  localparam integer RECORD_W = BEATS * BEAT_W;
  localparam integer LANES = RECORD_W / AMV_FP_W - 1;
  localparam integer COL_W = AMV_VERTEX_W;
  localparam integer BEAT_IDX_W = 4;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = AMV_LY_RECORD_BEATS[BEAT_IDX_W-1:0] - 1'b1;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer OUT_W = COL_W + AMV_WARP_W;
  localparam integer PENDING_W = 2;

  input wire clk;
  input wire rst_n;

  // Problem control
  input wire start;
  input wire aborting;
  input wire [COL_W-1:0] cfg_n;
  input wire [AMV_BAND_W-1:0] cfg_p;
  output reg busy;
  output reg done;
  output reg overflow;
  output reg saturated;

  // L/y records, last column first
  input wire in_valid;
  output wire in_ready;
  input wire [BEAT_W-1:0] in_data;

  // Warp words, last vertex first
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_WARP_W-1:0] out_data;
  output wire [COL_W-1:0] out_index;

  // Problem state
  reg stopping;
  reg [COL_W-1:0] records_left;
  reg [COL_W-1:0] columns_left;
  reg [COL_W-1:0] column;
  reg [PENDING_W-1:0] pending;

  // Record being gathered
  reg [RECORD_W-1:0] record;
  reg [BEAT_IDX_W-1:0] in_beat;
  reg record_full;

  // Lane masks and the x window
  reg [LANES-1:0] band_mask;
  reg [LANES-1:0] lane_mask;
  reg [LANES-1:0] band_mask_next;
  reg [31:0] x_last;
  reg x_ready;
  reg [(LANES-1)*32-1:0] x_window;

  wire accept;
  wire issue;
  wire room;
  wire drained;
  wire [31:0] x_newest;
  wire [LANES*32-1:0] operand_a;
  wire [LANES*32-1:0] operand_b;

  wire dot_valid;
  wire [31:0] dot_word;
  wire dot_overflow;
  wire [COL_W-1:0] dot_index;
  wire fix_valid;
  wire [AMV_WARP_W-1:0] fix_value;
  wire fix_overflow;
  wire [COL_W-1:0] fix_index;
  wire fifo_valid;
  wire fifo_pop;
  wire [OUT_ADDR_W:0] fifo_level;

  integer lane;
  genvar operand;

  // Issue a column once its record is complete, x(j+1) has returned and the
  // output FIFO has room for the result
  assign room = ({1'b0, fifo_level} + {{(OUT_ADDR_W + 2 - PENDING_W) {1'b0}}, pending})
              < OUT_DEPTH[OUT_ADDR_W+1:0];
  assign issue = busy & ~stopping & (columns_left != {COL_W{1'b0}}) & record_full
               & (x_ready | dot_valid) & room;

  // Take the next record's first beat in the cycle its predecessor issues
  assign in_ready = busy & ~stopping & (records_left != {COL_W{1'b0}}) & (~record_full | issue);
  assign accept = in_valid & in_ready;

  assign drained = (pending == {PENDING_W{1'b0}}) & (fifo_level == {(OUT_ADDR_W + 1) {1'b0}});

  // Decode the band mask
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      band_mask_next[lane] = (lane[AMV_BAND_W-1:0] < cfg_p);
    end
  end

  // Start, abort and finish a problem. An abort takes effect from the next
  // cycle, which keeps the aborting input off the handshake paths.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      stopping <= 1'b0;
    end else begin
      done <= 1'b0;
      if (!busy) begin
        if (start && !aborting) begin
          busy <= 1'b1;
        end
      end else if (aborting || stopping) begin
        stopping <= 1'b1;
        if (drained) begin
          busy <= 1'b0;
          stopping <= 1'b0;
        end
      end else if ((columns_left == {COL_W{1'b0}}) && drained) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end
  end

  // Count records and columns. An abort leaves the counters alone, which keeps
  // the aborting input off the decrements. Issue and in_ready wait on stopping,
  // and a start reloads the counters.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_left <= {COL_W{1'b0}};
      columns_left <= {COL_W{1'b0}};
      column <= {COL_W{1'b0}};
      band_mask <= {LANES{1'b0}};
    end else if (start && !busy) begin
      records_left <= cfg_n;
      columns_left <= cfg_n;
      column <= cfg_n - 1'b1;
      band_mask <= band_mask_next;
    end else begin
      if (accept && (in_beat == LAST_BEAT)) begin
        records_left <= records_left - 1'b1;
      end
      if (issue) begin
        columns_left <= columns_left - 1'b1;
        column <= column - 1'b1;
      end
    end
  end

  // Gather record beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat <= {BEAT_IDX_W{1'b0}};
      record_full <= 1'b0;
    end else if (!busy || aborting || stopping) begin
      in_beat <= {BEAT_IDX_W{1'b0}};
      record_full <= 1'b0;
    end else begin
      if (accept) begin
        in_beat <= (in_beat == LAST_BEAT) ? {BEAT_IDX_W{1'b0}} : in_beat + 1'b1;
      end
      if (accept && (in_beat == LAST_BEAT)) begin
        record_full <= 1'b1;
      end else if (issue) begin
        record_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      record[in_beat*BEAT_W+:BEAT_W] <= in_data;
    end
  end

  // Count results in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {PENDING_W{1'b0}};
    end else begin
      pending <= pending + {{(PENDING_W - 1) {1'b0}}, issue} - {{(PENDING_W - 1) {1'b0}}, fix_valid};
    end
  end

  // Enable lane m once x(j+1+m) exists and m lies inside the band
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mask <= {LANES{1'b0}};
      x_ready   <= 1'b0;
    end else if (start && !busy) begin
      lane_mask <= {LANES{1'b0}};
      x_ready   <= 1'b1;
    end else begin
      if (issue) begin
        lane_mask <= {lane_mask[LANES-2:0], 1'b1} & band_mask;
      end
      if (issue) begin
        x_ready <= 1'b0;
      end else if (dot_valid) begin
        x_ready <= 1'b1;
      end
    end
  end

  // Keep the newest x apart from the window so that a column can issue in the
  // cycle its predecessor's result appears
  assign x_newest = dot_valid ? dot_word : x_last;

  always @(posedge clk) begin
    if (start && !busy) begin
      x_last <= AMV_FP_ZERO;
    end else if (dot_valid) begin
      x_last <= dot_word;
    end
    if (issue) begin
      x_window <= {x_window[(LANES-2)*32-1:0], x_newest};
    end
  end

  // Route L(j+1+m, j) and x(j+1+m) to lane m
  generate
    for (operand = 0; operand < LANES; operand = operand + 1) begin : g_operand
      assign operand_a[operand*32+:32] = lane_mask[operand] ? record[(operand+1)*32+:32] : AMV_FP_ZERO;
      if (operand == 0) begin : g_newest
        assign operand_b[31:0] = x_newest;
      end else begin : g_window
        assign operand_b[operand*32+:32] = x_window[(operand-1)*32+:32];
      end
    end
  endgenerate

  // Form x(j) = y(j) - sum of L(i, j) x(i)
  amv_pcs_dot #(
      .LANES(LANES),
      .TAG_W(COL_W)
  ) u_dot (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (issue),
      .in_a         (operand_a),
      .in_b         (operand_b),
      .in_negate    ({LANES{1'b1}}),
      .in_terms_en  (1'b1),
      .in_addend    (record[31:0]),
      .in_tag       (column),
      .out_valid    (dot_valid),
      .out_word     (dot_word),
      .out_overflow (dot_overflow),
      .out_tag      (dot_index),
      .prod_valid   (),
      .prod_word    (),
      .prod_overflow(),
      .prod_tag     ()
  );

  // Convert to the warp word
  amv_fp_to_fixed #(
      .OUT_W(AMV_WARP_W),
      .FRAC (AMV_WARP_FRAC),
      .TAG_W(COL_W)
  ) u_fixed (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (dot_valid),
      .in_word     (dot_word),
      .in_tag      (dot_index),
      .out_valid   (fix_valid),
      .out_value   (fix_value),
      .out_overflow(fix_overflow),
      .out_tag     (fix_index)
  );

  // Hold the flags until the next start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow  <= 1'b0;
      saturated <= 1'b0;
    end else if (start && !busy) begin
      overflow  <= 1'b0;
      saturated <= 1'b0;
    end else if (busy && !stopping) begin
      if (dot_valid && dot_overflow) begin
        overflow <= 1'b1;
      end
      if (fix_valid && fix_overflow) begin
        saturated <= 1'b1;
      end
    end
  end

  // Queue warp words. Room is reserved at issue, so the FIFO never refuses a
  // result. Results of an aborted problem are dropped, and the FIFO empties
  // itself instead of offering them.
  amv_sync_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fix_valid & ~stopping),
      .in_ready (),
      .in_data  ({fix_index, fix_value}),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data ({out_index, out_data}),
      .level    (fifo_level)
  );

  assign out_valid = fifo_valid & ~stopping;
  assign fifo_pop  = fifo_valid & (out_ready | stopping);

endmodule
