// Panel output path
module amv_panel_out (
    clk,
    rst_n,
    panel_clk,
    panel_rst_n,
    cfg_out_delay,
    cfg_step_y,
    cfg_panel_h,
    cfg_view_h,
    po_frame_start,
    po_line_end,
    po_retire_grant,
    po_in_valid,
    po_in_ready,
    po_in_data,
    po_in_sof,
    po_in_eol,
    po_discard_inc,
    po_underrun_inc,
    vout_tdata,
    vout_tuser,
    vout_tlast,
    vout_tvalid,
    vout_tready
);

  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"

  parameter integer FIFO_ADDR_W = 4;

  localparam integer ROW_W = AMV_PANEL_Y_W;
  localparam integer LINE_W = AMV_VIEW_Y_W;
  localparam integer DELAY_W = AMV_OUT_DELAY_FIELD_W;
  localparam integer STEP_W = AMV_PANEL_STEP_Y_W;
  localparam integer FRAC_W = 12;
  localparam integer ALLOW_W = 16 + FRAC_W;
  localparam integer WORD_W = AMV_VID_DATA_W;
  localparam integer SOF_BIT = WORD_W - 1;
  localparam integer EOL_BIT = WORD_W - 2;
  localparam integer COUNT_W = 4;
  localparam integer PENDING_W = 5;
  localparam integer PRIME_W = 4;
  localparam integer PERIOD_W = 16;

  // Core clock side
  input wire clk;
  input wire rst_n;

  // Panel clock side
  input wire panel_clk;
  input wire panel_rst_n;

  // Frame settings, held through the frame
  input wire [DELAY_W-1:0] cfg_out_delay;
  input wire [STEP_W-1:0] cfg_step_y;
  input wire [ROW_W-1:0] cfg_panel_h;
  input wire [LINE_W-1:0] cfg_view_h;

  // Input frame progress and retire pacing
  input wire po_frame_start;
  input wire po_line_end;
  output reg po_retire_grant;

  // Normalized pixels; bits 31:30 of the pixel are zero by format
  input wire po_in_valid;
  output wire po_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORD_W-1:0] po_in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire po_in_sof;
  input wire po_in_eol;

  // Counter events
  output reg po_discard_inc;
  output reg po_underrun_inc;

  // Panel stream
  output wire [WORD_W-1:0] vout_tdata;
  output wire vout_tuser;
  output wire vout_tlast;
  output wire vout_tvalid;
  input wire vout_tready;

  function automatic [COUNT_W-1:0] gray_to_bin;
    input [COUNT_W-1:0] gray;
    integer bit_index;
    begin
      gray_to_bin[COUNT_W-1] = gray[COUNT_W-1];
      for (bit_index = COUNT_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        gray_to_bin[bit_index] = gray_to_bin[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  // Retire pacing
  reg [LINE_W-1:0] line_count;
  reg [ALLOW_W-1:0] rows_allowed;
  reg input_done;
  reg [ROW_W-1:0] rows_granted;
  reg row_open;

  reg [PERIOD_W-1:0] line_timer;
  reg [PERIOD_W-1:0] line_period;
  wire [LINE_W-1:0] line_count_next;
  wire line_step;
  wire virtual_line;
  wire delay_reached;
  wire [ALLOW_W-1:0] step_rows;
  wire [ALLOW_W-1:0] granted_rows;
  wire [ALLOW_W-1:0] all_rows;
  wire [LINE_W:0] image_end;
  wire image_done;
  wire grant_next;

  // Discard after a panel reset
  wire panel_up_async;
  wire panel_up;
  wire panel_down;
  wire panel_fall;
  reg panel_down_prev;
  reg running;
  reg discard;
  reg armed;
  wire drop;
  wire take;
  wire fifo_wr_valid;
  wire fifo_wr_ready;
  wire [WORD_W-1:0] fifo_wr_data;

  // Underrun count, core side
  wire [COUNT_W-1:0] underrun_gray_meta;
  reg [COUNT_W-1:0] underrun_gray_core;
  reg [COUNT_W-1:0] underrun_seen;
  reg [PRIME_W-1:0] underrun_prime;
  reg [PENDING_W-1:0] underrun_pending;
  wire [COUNT_W-1:0] underrun_bin;
  wire [COUNT_W-1:0] underrun_delta;
  wire [PENDING_W-1:0] underrun_add;
  wire [PENDING_W-1:0] underrun_pending_next;

  // Panel side
  wire core_up_panel;
  wire line_rst_n;
  wire fifo_rd_valid;
  wire fifo_rd_ready;
  wire [WORD_W-1:0] fifo_rd_data;
  wire [WORD_W-1:0] out_word;
  wire out_take;
  wire underrun_cycle;
  reg frame_seen;
  reg inside_line;
  reg [COUNT_W-1:0] underrun_count;
  reg [COUNT_W-1:0] underrun_gray;
  wire [COUNT_W-1:0] underrun_count_next;

  // Count input lines and the panel rows they allow
  assign line_count_next = line_count + 1'b1;
  assign delay_reached = line_count_next >= {{(LINE_W - DELAY_W) {1'b0}}, cfg_out_delay};
  assign step_rows = {{(ALLOW_W - STEP_W) {1'b0}}, cfg_step_y};
  assign granted_rows = {{(ALLOW_W - ROW_W - FRAC_W) {1'b0}}, rows_granted, {FRAC_W{1'b0}}};

  // Go on stepping at the period of the frame's last line once its lines are in, so that the last
  // rows are not granted ahead of the render
  assign virtual_line = input_done & (line_timer == line_period);
  assign line_step = po_line_end | virtual_line;

  // Release every row once the step reaches the nominal row below the last source row. A panel
  // taller than the image would otherwise pace its bottom rows at the input line period, so the
  // frame would end after the next input start of frame and hold it at the port.
  assign all_rows = {{(ALLOW_W - ROW_W - FRAC_W) {1'b0}}, cfg_panel_h, {FRAC_W{1'b0}}};
  assign image_end = {1'b0, cfg_view_h} + {{(LINE_W + 1 - DELAY_W) {1'b0}}, cfg_out_delay};
  assign image_done = (line_count_next >= cfg_view_h) & ({1'b0, line_count_next} + 1'b1 >= image_end);

  // Keep one row at a time between the window and the FIFO, so that a row starts its retire
  // only when the output is ready for it and its late contributions still count.
  assign grant_next = ~po_frame_start & ~row_open & (rows_granted < cfg_panel_h) &
                      (granted_rows < rows_allowed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count <= {LINE_W{1'b0}};
      rows_allowed <= {ALLOW_W{1'b0}};
      input_done <= 1'b0;
      rows_granted <= {ROW_W{1'b0}};
      row_open <= 1'b0;
      po_retire_grant <= 1'b0;
      line_timer <= {PERIOD_W{1'b0}};
      line_period <= {PERIOD_W{1'b1}};
    end else begin
      po_retire_grant <= grant_next;

      // Time each line, saturating
      if (po_frame_start || line_step) begin
        line_timer <= {PERIOD_W{1'b0}};
      end else if (line_timer != {PERIOD_W{1'b1}}) begin
        line_timer <= line_timer + 1'b1;
      end
      if (po_line_end && !po_frame_start) begin
        line_period <= line_timer;
      end

      if (po_frame_start) begin
        line_count   <= {LINE_W{1'b0}};
        rows_allowed <= (cfg_out_delay == {DELAY_W{1'b0}}) ? step_rows : {ALLOW_W{1'b0}};
        input_done   <= 1'b0;
        rows_granted <= {ROW_W{1'b0}};
      end else begin
        if (line_step) begin
          line_count <= line_count_next;
          if (image_done) begin
            rows_allowed <= all_rows;
          end else if (delay_reached) begin
            rows_allowed <= rows_allowed + step_rows;
          end
        end
        if (po_line_end && line_count_next == cfg_view_h) begin
          input_done <= 1'b1;
        end
        if (grant_next) begin
          rows_granted <= rows_granted + 1'b1;
        end
      end

      // Close the row when its last pixel is written or discarded
      if (po_frame_start) begin
        row_open <= 1'b0;
      end else if (grant_next) begin
        row_open <= 1'b1;
      end else if (take & po_in_eol) begin
        row_open <= 1'b0;
      end
    end
  end

  // See the panel reset on the core clock. The first stage asserts at once, so even a short
  // panel reset is caught, and the second stage takes it out of metastability.
  amv_reset_sync u_panel_reset_core (
      .clk(clk),
      .rst_async_n(panel_rst_n),
      .rst_sync_n(panel_up_async)
  );

  amv_sync_2ff #(
      .WIDTH(1)
  ) u_panel_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (panel_up_async),
      .q    (panel_up)
  );

  // A core reset starts as if the panel had just been reset, so the synchronizer filling up
  // afterwards is not taken for a new panel reset
  assign panel_down = ~panel_up;
  assign panel_fall = panel_down & ~panel_down_prev;

  // Discard until the output start of frame of a frame that started after the reset, once the
  // panel is up. A pixel waiting on the FIFO is withdrawn when the reset is seen, because the
  // FIFO would deliver it afterwards.
  assign drop = discard & ~(armed & po_in_sof & ~panel_down);
  assign fifo_wr_valid = po_in_valid & ~drop;
  assign po_in_ready = running & (drop | fifo_wr_ready);
  assign take = po_in_valid & po_in_ready;
  assign fifo_wr_data = {po_in_sof, po_in_eol, po_in_data[AMV_PIXEL_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      panel_down_prev <= 1'b1;
      discard <= 1'b1;
      armed <= 1'b0;
      po_discard_inc <= 1'b0;
    end else begin
      running <= 1'b1;
      panel_down_prev <= panel_down;
      po_discard_inc <= take & drop;

      // Arm at an input start of frame, and give up a frame whose output starts too early
      if (po_frame_start & (discard | panel_fall)) begin
        armed <= 1'b1;
      end else if (panel_fall | (take & po_in_sof)) begin
        armed <= 1'b0;
      end

      if (panel_fall) begin
        discard <= 1'b1;
      end else if (take & ~drop) begin
        discard <= 1'b0;
      end
    end
  end

  // Output FIFO
  amv_async_fifo #(
      .WIDTH (WORD_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(fifo_wr_valid),
      .wr_ready(fifo_wr_ready),
      .wr_data (fifo_wr_data),
      .rd_clk  (panel_clk),
      .rd_rst_n(panel_rst_n),
      .rd_valid(fifo_rd_valid),
      .rd_ready(fifo_rd_ready),
      .rd_data (fifo_rd_data)
  );

  // Register the panel stream
  amv_reg_slice #(
      .WIDTH(WORD_W)
  ) u_out_slice (
      .clk      (panel_clk),
      .rst_n    (panel_rst_n),
      .in_valid (fifo_rd_valid),
      .in_ready (fifo_rd_ready),
      .in_data  (fifo_rd_data),
      .out_valid(vout_tvalid),
      .out_ready(vout_tready),
      .out_data (out_word)
  );

  assign vout_tdata = {{(WORD_W - AMV_PIXEL_W) {1'b0}}, out_word[AMV_PIXEL_W-1:0]};
  assign vout_tuser = out_word[SOF_BIT];
  assign vout_tlast = out_word[EOL_BIT];

  // See the core reset on the panel clock
  amv_reset_sync u_core_reset_panel (
      .clk(panel_clk),
      .rst_async_n(rst_n),
      .rst_sync_n(core_up_panel)
  );

  // A line that either reset cuts short is not continued, so its state clears with both
  assign line_rst_n = panel_rst_n & core_up_panel;

  // Track the panel line and count empty cycles inside it
  assign out_take = vout_tvalid & vout_tready;
  assign underrun_cycle = inside_line & ~vout_tvalid;
  assign underrun_count_next = underrun_count + 1'b1;

  // Words of a cut line may still leave after a reset, so lines count again from the next
  // start of frame
  always @(posedge panel_clk or negedge line_rst_n) begin
    if (!line_rst_n) begin
      frame_seen  <= 1'b0;
      inside_line <= 1'b0;
    end else if (out_take) begin
      frame_seen  <= frame_seen | vout_tuser;
      inside_line <= (frame_seen | vout_tuser) & ~vout_tlast;
    end
  end

  // The underrun count lives through a panel reset and clears with the core counter
  always @(posedge panel_clk or negedge core_up_panel) begin
    if (!core_up_panel) begin
      underrun_count <= {COUNT_W{1'b0}};
      underrun_gray  <= {COUNT_W{1'b0}};
    end else if (underrun_cycle) begin
      underrun_count <= underrun_count_next;
      underrun_gray  <= underrun_count_next ^ (underrun_count_next >> 1);
    end
  end

  // Bring the Gray count to the core clock
  amv_sync_2ff #(
      .WIDTH(COUNT_W)
  ) u_underrun_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (underrun_gray),
      .q    (underrun_gray_meta)
  );

  assign underrun_bin = gray_to_bin(underrun_gray_core);
  assign underrun_delta = underrun_prime[PRIME_W-1] ? underrun_bin - underrun_seen : {COUNT_W{1'b0}};
  assign underrun_add = {{(PENDING_W - COUNT_W) {1'b0}}, underrun_delta};
  assign underrun_pending_next = underrun_pending + underrun_add - {{(PENDING_W - 1) {1'b0}}, po_underrun_inc};

  // Turn count steps into one increment a cycle. The panel clock is the slower one, so the
  // backlog stays small. The first count after a core reset only sets the reference.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underrun_gray_core <= {COUNT_W{1'b0}};
      underrun_seen <= {COUNT_W{1'b0}};
      underrun_prime <= {PRIME_W{1'b0}};
      underrun_pending <= {PENDING_W{1'b0}};
      po_underrun_inc <= 1'b0;
    end else begin
      underrun_gray_core <= underrun_gray_meta;
      underrun_seen <= underrun_bin;
      underrun_prime <= {underrun_prime[PRIME_W-2:0], 1'b1};
      underrun_pending <= underrun_pending_next;
      po_underrun_inc <= underrun_pending_next != {PENDING_W{1'b0}};
    end
  end

endmodule
