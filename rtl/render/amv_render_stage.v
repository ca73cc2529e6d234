// Render stage
module amv_render_stage (
    clk,
    rst_n,
    rs_start,
    rs_set,
    rs_frame,
    rs_warp_slot,
    rs_warp_valid,
    rs_scratch,
    rs_busy,
    rs_done,
    rs_sums_load,
    rs_sum_emitted,
    rs_sum_retired,
    rs_sum_late,
    rs_sum_early,
    rs_sum_discard,
    rs_cnt_late_inc,
    rs_cnt_early_inc,
    rs_late_event,
    wf_arvalid,
    wf_arready,
    wf_araddr,
    wf_arlen,
    wf_rvalid,
    tex_arvalid,
    tex_arready,
    tex_araddr,
    tex_arlen,
    tex_rvalid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    fw_awvalid,
    fw_awready,
    fw_awaddr,
    fw_awlen,
    fw_wvalid,
    fw_wready,
    fw_wdata,
    fw_wstrb,
    fw_bvalid,
    fw_bresp,
    vid_valid,
    vid_ready,
    vid_data,
    vid_sof,
    vid_eol,
    vid_frame_abort,
    out_retire_grant,
    out_valid,
    out_ready,
    out_data,
    out_sof,
    out_eol,
    out_wait
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  parameter integer INLINE = 0;
  parameter integer PANEL_W_MAX = AMV_PANEL_W_MAX;
  parameter integer WINDOW_ADDR_W = 15;
  parameter integer LINE_DEPTH = 16384;
  parameter integer LINE_ADDR_W = 14;

  localparam integer UNITS = AMV_RENDER_UNITS;
  localparam integer SUM_W = AMV_SUM_COUNTER_W;
  localparam integer HALF_W = SUM_W / 2;
  localparam integer COUNT_W = 32;
  localparam integer STEP_W = 6;
  localparam integer GROUP_W = AMV_GROUP_DATA_W;
  localparam integer LANES = AMV_GROUP_LANES;

  // Register set words
  localparam integer WORD_SIGMA2_DISP = ({16'd0, AMV_REG_SIGMA2_DISP} - {16'd0, AMV_REG_SHADOW_FIRST}) / 4;
  localparam integer WORD_ZERO_CODE = ({16'd0, AMV_REG_ZERO_CODE} - {16'd0, AMV_REG_SHADOW_FIRST}) / 4;

  input wire clk;
  input wire rst_n;

  // Stage control
  input wire rs_start;
  input wire [AMV_SET_W-1:0] rs_set;
  // Only the descriptor of the frame record is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_FRAME_W-1:0] rs_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_WARP_SLOT_W-1:0] rs_warp_slot;
  input wire rs_warp_valid;
  // The scratch area is 4 KB aligned
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_AXI_ADDR_W-1:0] rs_scratch;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg rs_busy;
  output reg rs_done;

  // Frame sums and drop counts toward the registers
  output reg rs_sums_load;
  output reg [SUM_W-1:0] rs_sum_emitted;
  output wire [SUM_W-1:0] rs_sum_retired;
  output wire [SUM_W-1:0] rs_sum_late;
  output wire [SUM_W-1:0] rs_sum_early;
  output wire [SUM_W-1:0] rs_sum_discard;
  output wire rs_cnt_late_inc;
  output wire rs_cnt_early_inc;
  output reg rs_late_event;

  // Warp fetch read client
  output wire wf_arvalid;
  input wire wf_arready;
  output wire [AMV_AXI_ADDR_W-1:0] wf_araddr;
  output wire [AMV_AXI_LEN_W-1:0] wf_arlen;
  input wire wf_rvalid;

  // Texture read client
  output wire tex_arvalid;
  input wire tex_arready;
  output wire [AMV_AXI_ADDR_W-1:0] tex_araddr;
  output wire [AMV_AXI_LEN_W-1:0] tex_arlen;
  input wire tex_rvalid;

  // Read data, shared by both clients
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;

  // Frame writer write client
  output wire fw_awvalid;
  input wire fw_awready;
  output wire [AMV_AXI_ADDR_W-1:0] fw_awaddr;
  output wire [AMV_AXI_LEN_W-1:0] fw_awlen;
  output wire fw_wvalid;
  input wire fw_wready;
  output wire [AMV_AXI_DATA_W-1:0] fw_wdata;
  output wire [AMV_AXI_STRB_W-1:0] fw_wstrb;
  input wire fw_bvalid;
  input wire [1:0] fw_bresp;

  // Frame stream of the inline build
  input wire vid_valid;
  output wire vid_ready;
  input wire [AMV_VID_DATA_W-1:0] vid_data;
  input wire vid_sof;
  input wire vid_eol;
  input wire vid_frame_abort;

  // Panel output of the inline build
  input wire out_retire_grant;
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_VID_DATA_W-1:0] out_data;
  output wire out_sof;
  output wire out_eol;
  output wire out_wait;

  // Frame fields
  wire [AMV_VIEW_X_W-1:0] cfg_view_w;
  wire [AMV_VIEW_Y_W-1:0] cfg_view_h;
  wire cfg_top_bottom;
  wire [AMV_PANEL_X_W-1:0] cfg_panel_w;
  wire [AMV_PANEL_Y_W-1:0] cfg_panel_h;
  wire [AMV_LATTICE_W-1:0] cfg_lattice;
  wire [AMV_SIGMA2_W-1:0] cfg_sigma2_disp;
  wire [AMV_OUT_DELAY_FIELD_W-1:0] cfg_margin;
  wire [AMV_CHANNEL_W-1:0] cfg_zero_code;
  wire [AMV_AXI_ADDR_W-1:0] cfg_in_addr;
  wire [AMV_DESC_STRIDE_W-1:0] cfg_in_stride;
  wire [AMV_AXI_ADDR_W-1:0] cfg_out_addr;
  wire [AMV_DESC_STRIDE_W-1:0] cfg_out_stride;

  // Frame control
  reg frame_go;
  reg seen_warp;
  reg seen_texture;
  reg seen_window;
  reg window_discarded;
  reg seen_writer;
  wire all_seen;

  // Unit done pulses
  wire wi_done;
  wire wi_abort;
  wire tex_done;
  wire win_frame_closed;
  wire fw_done;

  // Texture stream
  wire tex_valid;
  wire tex_ready;
  wire [AMV_VID_DATA_W-1:0] tex_data;

  // Splat jobs
  wire [UNITS-1:0] splat_valid;
  wire [UNITS-1:0] splat_ready;
  wire [UNITS*AMV_SPLAT_W-1:0] splat_data;

  // Contribution groups
  wire [UNITS-1:0] group_valid;
  wire [UNITS-1:0] group_ready;
  wire [UNITS*LANES-1:0] group_mask;
  wire [UNITS*GROUP_W-1:0] group_data;
  wire [UNITS*SUM_W-1:0] unit_weight_sum;

  // Merged contributions
  wire [UNITS-1:0] merged_valid;
  wire [UNITS-1:0] merged_ready;
  wire [UNITS*AMV_L1_OUT_RECORDS-1:0] merged_mask;
  wire [UNITS*AMV_L1_OUT_W-1:0] merged_data;

  // Window pacing and early end
  wire win_grant;
  wire win_discard;
  wire win_discard_done;
  wire win_out_wait;

  // Window toward the normalizer
  wire [AMV_PANEL_Y_W-1:0] win_retire_row;
  wire retired_valid;
  wire retired_ready;
  wire [AMV_RSUM_W-1:0] retired_data;

  // The drop counts are followed through their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMV_DROP_COUNT_W-1:0] win_count_late;
  wire [AMV_DROP_COUNT_W-1:0] win_count_early;
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalized pixels
  wire pixel_valid;
  wire pixel_ready;
  wire [AMV_VID_DATA_W-1:0] pixel_data;
  wire pixel_sof;
  wire pixel_eol;

  // Emitted weight adder tree
  reg [HALF_W:0] emit_low_pair_s1[0:1];
  reg [HALF_W-1:0] emit_high_pair_s1[0:1];
  reg [HALF_W+1:0] emit_low_s2;
  reg [HALF_W-1:0] emit_high_s2;

  // Drop counts
  reg [STEP_W-1:0] late_seen;
  reg [STEP_W-1:0] early_seen;
  reg [COUNT_W-1:0] late_pending;
  reg [COUNT_W-1:0] early_pending;
  wire [STEP_W-1:0] late_step;
  wire [STEP_W-1:0] early_step;

  // Error flags are visible on the AXI port and are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire tex_error;
  wire fw_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // The window's own sum of taken weight is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] win_sum_in;
  /* verilator lint_on UNUSEDSIGNAL */

  integer unit;

  // Decode the frame context
  assign cfg_view_w = rs_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_W_LSB+:AMV_IN_SIZE_W_W];
  assign cfg_view_h = rs_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_IN_SIZE_H_W];
  assign cfg_top_bottom = rs_set[32*AMV_WORD_IN_FORMAT+AMV_FMT_TOP_BOTTOM_BIT];
  assign cfg_panel_w = rs_set[32*AMV_WORD_PANEL_SIZE+AMV_PANEL_SIZE_W_LSB+:AMV_PANEL_SIZE_W_W];
  assign cfg_panel_h = rs_set[32*AMV_WORD_PANEL_SIZE+AMV_PANEL_SIZE_H_LSB+:AMV_PANEL_SIZE_H_W];
  assign cfg_lattice = rs_set[32*AMV_WORD_LATTICE+:AMV_LATTICE_W];
  assign cfg_sigma2_disp = rs_set[32*WORD_SIGMA2_DISP+:AMV_SIGMA2_W];
  assign cfg_margin = rs_set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_MARGIN_LSB+:AMV_OUT_DELAY_FIELD_W];
  assign cfg_zero_code = rs_set[32*WORD_ZERO_CODE+:AMV_CHANNEL_W];
  assign cfg_in_addr = rs_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_ADDR_LSB+:AMV_AXI_ADDR_W];
  assign cfg_in_stride = rs_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_STRIDE_LSB+:AMV_DESC_STRIDE_W];
  assign cfg_out_addr = rs_frame[AMV_FRAME_DESC_LSB+AMV_DESC_OUT_ADDR_LSB+:AMV_AXI_ADDR_W];
  assign cfg_out_stride = rs_frame[AMV_FRAME_DESC_LSB+AMV_DESC_OUT_STRIDE_LSB+:AMV_DESC_STRIDE_W];

  // Start every unit a cycle after the stage start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_go <= 1'b0;
      rs_busy <= 1'b0;
      rs_done <= 1'b0;
      rs_sums_load <= 1'b0;
      seen_warp <= 1'b0;
      seen_texture <= 1'b0;
      seen_window <= 1'b0;
      window_discarded <= 1'b0;
      seen_writer <= 1'b0;
    end else begin
      frame_go <= rs_start & ~rs_busy;
      rs_done <= 1'b0;
      rs_sums_load <= 1'b0;
      if (rs_start && !rs_busy) begin
        rs_busy <= 1'b1;
      end
      if (frame_go) begin
        seen_warp <= 1'b0;
        seen_texture <= 1'b0;
        seen_window <= 1'b0;
        window_discarded <= 1'b0;
        seen_writer <= 1'b0;
      end else begin
        seen_warp <= seen_warp | wi_done;
        seen_texture <= seen_texture | tex_done;
        seen_writer <= seen_writer | fw_done;

        // Take the window as finished at its frame close, after an early end only at the end of
        // its clear. A close taken before the early end is withdrawn, because the clear still
        // follows and the next frame start would cut it short.
        if (win_discard) begin
          seen_window <= 1'b0;
          window_discarded <= 1'b1;
        end else begin
          seen_window <= seen_window | (window_discarded ? win_discard_done : win_frame_closed);
        end
      end
      if (rs_busy && !frame_go && all_seen) begin
        rs_busy <= 1'b0;
        rs_done <= 1'b1;
        rs_sums_load <= 1'b1;
      end
    end
  end

  // Hold the done pulse until every drop has reached the counters
  assign all_seen = seen_warp & seen_texture & seen_window & seen_writer & ~rs_cnt_late_inc &
      ~rs_cnt_early_inc;

  // Texture source and panel sink of the build
  generate
    if (INLINE != 0) begin : g_inline
      reg frame_abort;
      reg discard_pulse;
      reg window_live;
      reg [AMV_PANEL_Y_W:0] grants_held;
      reg grants_stale;
      reg [AMV_PANEL_Y_W-1:0] rows_out;
      reg output_done;
      wire input_sof;
      wire grant_pass;

      // Stop the frame at an early end of the input frame, also one in the cycle of the start
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frame_abort   <= 1'b0;
          discard_pulse <= 1'b0;
        end else begin
          discard_pulse <= 1'b0;
          if (vid_frame_abort && rs_busy && !frame_abort) begin
            frame_abort   <= 1'b1;
            discard_pulse <= 1'b1;
          end else if (frame_go || rs_done) begin
            frame_abort <= 1'b0;
          end
        end
      end

      assign wi_abort = frame_abort;
      assign win_discard = discard_pulse;

      // Source lines from the frame stream
      amv_line_buffer #(
          .DEPTH (LINE_DEPTH),
          .ADDR_W(LINE_ADDR_W)
      ) u_lines (
          .clk         (clk),
          .rst_n       (rst_n),
          .lb_in_valid (vid_valid),
          .lb_in_ready (vid_ready),
          .lb_in_data  (vid_data),
          .lb_in_sof   (vid_sof),
          .lb_in_eol   (vid_eol),
          .lb_abort    (vid_frame_abort),
          .lb_start    (frame_go),
          .lb_stop     (rs_done | (vid_frame_abort & rs_busy)),
          .lb_out_valid(tex_valid),
          .lb_out_ready(tex_ready),
          .lb_out_data (tex_data)
      );

      // Hold the output's row grants from its input start of frame until the window runs that
      // frame, because an early end delays the next render start past the first grants. A grant
      // in the cycle of the start of frame still belongs to the frame before.
      assign input_sof = vid_valid & vid_ready & vid_sof;
      assign grant_pass = window_live & ~frame_abort & (grants_held != {(AMV_PANEL_Y_W + 1) {1'b0}});
      assign win_grant = grant_pass;

      // Drop the grants from an early end up to the next input start of frame. The output goes on
      // pacing the ended frame while the input pads it, and the next render can start before its
      // start of frame reaches the stage, so a grant held from the padding would reach the new frame.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grants_stale <= 1'b0;
        end else if (input_sof) begin
          grants_stale <= 1'b0;
        end else if (vid_frame_abort) begin
          grants_stale <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grants_held <= {(AMV_PANEL_Y_W + 1) {1'b0}};
          window_live <= 1'b0;
        end else begin
          if (input_sof || vid_frame_abort || grants_stale) begin
            grants_held <= {(AMV_PANEL_Y_W + 1) {1'b0}};
          end else begin
            grants_held <= grants_held + {{AMV_PANEL_Y_W{1'b0}}, out_retire_grant} -
                {{AMV_PANEL_Y_W{1'b0}}, grant_pass};
          end
          if (frame_go) begin
            window_live <= 1'b1;
          end else if (rs_done) begin
            window_live <= 1'b0;
          end
        end
      end

      // Count the rows that leave toward the panel
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rows_out <= {AMV_PANEL_Y_W{1'b0}};
          output_done <= 1'b0;
        end else begin
          output_done <= 1'b0;
          if (frame_go) begin
            rows_out <= {AMV_PANEL_Y_W{1'b0}};
          end else if (pixel_valid && pixel_ready && pixel_eol) begin
            rows_out <= rows_out + 1'b1;
            output_done <= rows_out == cfg_panel_h - 1'b1;
          end
        end
      end

      assign fw_done = output_done | win_discard_done;
      assign tex_done = 1'b1;
      assign tex_error = 1'b0;
      assign fw_error = 1'b0;
      assign out_valid = pixel_valid;
      assign pixel_ready = out_ready;
      assign out_data = pixel_data;
      assign out_sof = pixel_sof;
      assign out_eol = pixel_eol;
      assign out_wait = win_out_wait;

      // The texture and frame writer clients are idle in this build
      wire unused_memory_inputs;
      assign unused_memory_inputs = ^{tex_arready, tex_rvalid, fw_awready, fw_wready, fw_bvalid,
                                      fw_bresp, cfg_view_w, cfg_view_h, cfg_top_bottom,
                                      cfg_in_addr, cfg_in_stride, cfg_out_addr, cfg_out_stride};

      assign tex_arvalid = 1'b0;
      assign tex_araddr = {AMV_AXI_ADDR_W{1'b0}};
      assign tex_arlen = {AMV_AXI_LEN_W{1'b0}};
      assign fw_awvalid = 1'b0;
      assign fw_awaddr = {AMV_AXI_ADDR_W{1'b0}};
      assign fw_awlen = {AMV_AXI_LEN_W{1'b0}};
      assign fw_wvalid = 1'b0;
      assign fw_wdata = {AMV_AXI_DATA_W{1'b0}};
      assign fw_wstrb = {AMV_AXI_STRB_W{1'b0}};
    end else begin : g_m2m
      // Texture rows of the rendered frame
      amv_frame_fetch u_texture (
          .clk          (clk),
          .rst_n        (rst_n),
          .ff_start     (frame_go),
          .ff_addr      (cfg_in_addr),
          .ff_stride    (cfg_in_stride),
          .ff_view_w    (cfg_view_w),
          .ff_view_h    (cfg_view_h),
          .ff_top_bottom(cfg_top_bottom),
          .ff_done      (tex_done),
          .ff_error     (tex_error),
          .ff_arvalid   (tex_arvalid),
          .ff_arready   (tex_arready),
          .ff_araddr    (tex_araddr),
          .ff_arlen     (tex_arlen),
          .ff_rvalid    (tex_rvalid),
          .ff_rdata     (rd_rdata),
          .ff_rresp     (rd_rresp),
          .ff_out_valid (tex_valid),
          .ff_out_ready (tex_ready),
          .ff_out_data  (tex_data),
          .ff_out_sof   (),
          .ff_out_eol   ()
      );

      // Write the panel frame
      amv_frame_writer u_writer (
          .clk        (clk),
          .rst_n      (rst_n),
          .fw_start   (frame_go),
          .fw_addr    (cfg_out_addr),
          .fw_stride  (cfg_out_stride),
          .fw_panel_w (cfg_panel_w),
          .fw_panel_h (cfg_panel_h),
          .fw_in_valid(pixel_valid),
          .fw_in_ready(pixel_ready),
          .fw_in_data (pixel_data),
          .fw_in_sof  (pixel_sof),
          .fw_in_eol  (pixel_eol),
          .aw_valid   (fw_awvalid),
          .aw_ready   (fw_awready),
          .aw_addr    (fw_awaddr),
          .aw_len     (fw_awlen),
          .w_valid    (fw_wvalid),
          .w_ready    (fw_wready),
          .w_data     (fw_wdata),
          .w_strb     (fw_wstrb),
          .b_valid    (fw_bvalid),
          .b_resp     (fw_bresp),
          .fw_done    (fw_done),
          .fw_error   (fw_error)
      );

      // The frame stream and panel output are idle in this build
      wire unused_stream_inputs;
      assign unused_stream_inputs = ^{vid_valid, vid_data, vid_sof, vid_eol, vid_frame_abort,
                                      out_retire_grant, out_ready, win_out_wait};

      assign wi_abort = 1'b0;
      assign win_discard = 1'b0;
      assign win_grant = 1'b0;
      assign vid_ready = 1'b0;
      assign out_valid = 1'b0;
      assign out_data = {AMV_VID_DATA_W{1'b0}};
      assign out_sof = 1'b0;
      assign out_eol = 1'b0;
      assign out_wait = 1'b0;
    end
  endgenerate

  // Warp fetch and interpolation
  amv_warp_interp u_warp_interp (
      .clk          (clk),
      .rst_n        (rst_n),
      .wi_start     (frame_go),
      .wi_abort     (wi_abort),
      .wi_set       (rs_set),
      .wi_warp_slot (rs_warp_slot),
      .wi_warp_valid(rs_warp_valid),
      .wi_scratch   (rs_scratch[AMV_AXI_ADDR_W-1:12]),
      .wi_retire_row(win_retire_row),
      .wi_done      (wi_done),
      .tex_valid    (tex_valid),
      .tex_ready    (tex_ready),
      .tex_data     (tex_data),
      .splat_valid  (splat_valid),
      .splat_ready  (splat_ready),
      .splat_data   (splat_data),
      .rd_arvalid   (wf_arvalid),
      .rd_arready   (wf_arready),
      .rd_araddr    (wf_araddr),
      .rd_arlen     (wf_arlen),
      .rd_rvalid    (wf_rvalid),
      .rd_rdata     (rd_rdata),
      .rd_rresp     (rd_rresp),
      .rd_rlast     (rd_rlast)
  );

  // Render units and their caches
  genvar index;
  generate
    for (index = 0; index < UNITS; index = index + 1) begin : g_unit
      amv_ewa_unit u_ewa (
          .clk            (clk),
          .rst_n          (rst_n),
          .ewa_frame_start(frame_go),
          .ewa_panel_w    (cfg_panel_w),
          .ewa_panel_h    (cfg_panel_h),
          .ewa_lattice    (cfg_lattice),
          .ewa_sigma2_disp(cfg_sigma2_disp),
          .ewa_in_valid   (splat_valid[index]),
          .ewa_in_ready   (splat_ready[index]),
          .ewa_in_data    (splat_data[index*AMV_SPLAT_W+:AMV_SPLAT_W]),
          .ewa_out_valid  (group_valid[index]),
          .ewa_out_ready  (group_ready[index]),
          .ewa_out_mask   (group_mask[index*LANES+:LANES]),
          .ewa_out_data   (group_data[index*GROUP_W+:GROUP_W]),
          .ewa_weight_sum (unit_weight_sum[index*SUM_W+:SUM_W])
      );

      amv_l1_cache u_l1 (
          .clk         (clk),
          .rst_n       (rst_n),
          .l1_in_valid (group_valid[index]),
          .l1_in_ready (group_ready[index]),
          .l1_in_mask  (group_mask[index*LANES+:LANES]),
          .l1_in_data  (group_data[index*GROUP_W+:GROUP_W]),
          .l1_out_valid(merged_valid[index]),
          .l1_out_ready(merged_ready[index]),
          .l1_out_mask (merged_mask[index*AMV_L1_OUT_RECORDS+:AMV_L1_OUT_RECORDS]),
          .l1_out_data (merged_data[index*AMV_L1_OUT_W+:AMV_L1_OUT_W]),
          .l1_level    ()
      );
    end
  endgenerate

  // Sliding window, throttled by the retire row
  amv_window #(
      .PANEL_W_MAX(PANEL_W_MAX),
      .ADDR_W     (WINDOW_ADDR_W),
      .UNITS      (AMV_RENDER_UNITS),
      .RECORDS    (AMV_L1_OUT_RECORDS),
      .BANKS      (AMV_WINDOW_BANKS),
      .ROWS       (AMV_WINDOW_ROWS)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_panel_w     (cfg_panel_w),
      .cfg_panel_h     (cfg_panel_h),
      .cfg_m2m         (INLINE == 0),
      .cfg_margin      (cfg_margin),
      .win_frame_start (frame_go),
      .win_retire_grant(win_grant),
      .win_discard     (win_discard),
      .win_discard_done(win_discard_done),
      .win_out_wait    (win_out_wait),
      .win_frame_done  (),
      .win_frame_closed(win_frame_closed),
      .win_retire_row  (win_retire_row),
      .win_in_valid    (merged_valid),
      .win_in_ready    (merged_ready),
      .win_in_mask     (merged_mask),
      .win_in_data     (merged_data),
      .win_out_valid   (retired_valid),
      .win_out_ready   (retired_ready),
      .win_out_data    (retired_data),
      .win_sum_in      (win_sum_in),
      .win_sum_retired (rs_sum_retired),
      .win_sum_late    (rs_sum_late),
      .win_sum_early   (rs_sum_early),
      .win_sum_discard (rs_sum_discard),
      .win_count_late  (win_count_late),
      .win_count_early (win_count_early)
  );

  // Normalize retired pixels
  amv_normalize u_normalize (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_zero_code (cfg_zero_code),
      .norm_in_valid (retired_valid),
      .norm_in_ready (retired_ready),
      .norm_in_data  (retired_data),
      .norm_out_valid(pixel_valid),
      .norm_out_ready(pixel_ready),
      .norm_out_data (pixel_data),
      .norm_out_sof  (pixel_sof),
      .norm_out_eol  (pixel_eol)
  );

  // Add the four emitted sums in 24-bit halves, the carries a stage later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (unit = 0; unit < 2; unit = unit + 1) begin
        emit_low_pair_s1[unit]  <= {(HALF_W + 1) {1'b0}};
        emit_high_pair_s1[unit] <= {HALF_W{1'b0}};
      end
      emit_low_s2 <= {(HALF_W + 2) {1'b0}};
      emit_high_s2 <= {HALF_W{1'b0}};
      rs_sum_emitted <= {SUM_W{1'b0}};
    end else begin
      for (unit = 0; unit < 2; unit = unit + 1) begin
        emit_low_pair_s1[unit] <= {1'b0, unit_weight_sum[2*unit*SUM_W+:HALF_W]} +
            {1'b0, unit_weight_sum[(2*unit+1)*SUM_W+:HALF_W]};
        emit_high_pair_s1[unit] <= unit_weight_sum[2*unit*SUM_W+HALF_W+:HALF_W] +
            unit_weight_sum[(2*unit+1)*SUM_W+HALF_W+:HALF_W];
      end
      emit_low_s2 <= {1'b0, emit_low_pair_s1[0]} + {1'b0, emit_low_pair_s1[1]};
      emit_high_s2 <= emit_high_pair_s1[0] + emit_high_pair_s1[1];
      rs_sum_emitted <= {
        emit_high_s2 + {{(HALF_W - 2) {1'b0}}, emit_low_s2[HALF_W+1:HALF_W]},
        emit_low_s2[HALF_W-1:0]
      };
    end
  end

  // Pass drop counts on one at a time. The window adds at most one a bank in a cycle, 32 in all,
  // so the low six bits of its count give the step exactly.
  assign late_step = win_count_late[STEP_W-1:0] - late_seen;
  assign early_step = win_count_early[STEP_W-1:0] - early_seen;
  assign rs_cnt_late_inc = |late_pending;
  assign rs_cnt_early_inc = |early_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_seen <= {STEP_W{1'b0}};
      early_seen <= {STEP_W{1'b0}};
      late_pending <= {COUNT_W{1'b0}};
      early_pending <= {COUNT_W{1'b0}};
      rs_late_event <= 1'b0;
    end else begin
      late_seen <= frame_go ? {STEP_W{1'b0}} : win_count_late[STEP_W-1:0];
      early_seen <= frame_go ? {STEP_W{1'b0}} : win_count_early[STEP_W-1:0];
      late_pending <= late_pending + {{(COUNT_W - STEP_W) {1'b0}}, late_step} -
          {{(COUNT_W - 1) {1'b0}}, rs_cnt_late_inc};
      early_pending <= early_pending + {{(COUNT_W - STEP_W) {1'b0}}, early_step} -
          {{(COUNT_W - 1) {1'b0}}, rs_cnt_early_inc};
      rs_late_event <= (late_step != {STEP_W{1'b0}}) | (early_step != {STEP_W{1'b0}});
    end
  end

endmodule
