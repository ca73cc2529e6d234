// Analysis stage
module amv_analysis_stage (
    clk,
    rst_n,
    ana_start,
    ana_set,
    ana_frame,
    cfg_scratch,
    bin_start_allowed,
    ana_done,
    ana_truncated,
    ana_scene_cut,
    ana_matches,
    rd_arvalid,
    rd_arready,
    rd_araddr,
    rd_arlen,
    rd_rvalid,
    rd_rdata,
    rd_rresp,
    vid_valid,
    vid_ready,
    vid_accept,
    vid_data,
    vid_sof,
    vid_eol,
    vid_frame_end,
    vid_truncated,
    vid_frame_abort,
    binl_aw_valid,
    binl_aw_ready,
    binl_aw_addr,
    binl_aw_len,
    binl_w_valid,
    binl_w_ready,
    binl_w_data,
    binl_w_strb,
    binl_b_valid,
    binl_b_resp,
    binr_aw_valid,
    binr_aw_ready,
    binr_aw_addr,
    binr_aw_len,
    binr_w_valid,
    binr_w_ready,
    binr_w_data,
    binr_w_strb,
    binr_b_valid,
    binr_b_resp,
    map_wr_valid,
    map_wr_ready,
    map_wr_set,
    map_wr_view,
    map_wr_vertex,
    map_wr_saliency,
    map_wr_edge
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"
  `include "amv_regs.vh"

  localparam integer UP_W = AMV_PIXEL_W + AMV_VIEW_X_W + AMV_VIEW_Y_W + 2;
  localparam integer THUMB_W = AMV_LUMA_W + AMV_GRID_X_W + AMV_GRID_Y_W;
  localparam integer COUNT_W = AMV_CNT_W;

  parameter integer INLINE = 0;

  // Shadow words of the register set
  localparam integer W_IN_SIZE = ({16'd0, AMV_REG_IN_SIZE} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_IN_FORMAT = ({16'd0, AMV_REG_IN_FORMAT} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_ANA_STEP = ({16'd0, AMV_REG_ANA_STEP} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_GRID_SIZE = ({16'd0, AMV_REG_GRID_SIZE} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_GRID_STEP = ({16'd0, AMV_REG_GRID_STEP} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_GRID_RECIP = ({16'd0, AMV_REG_GRID_RECIP} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_FEAT_CFG = ({16'd0, AMV_REG_FEAT_CFG} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_MATCH_CFG = ({16'd0, AMV_REG_MATCH_CFG} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_MATCH_RANGE = ({16'd0, AMV_REG_MATCH_RANGE} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer W_SCENE_CUT = ({16'd0, AMV_REG_SCENE_CUT} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;

  // Units that report the end of a frame: fetch, scaler, scene cut, two binners, saliency
  localparam integer ENDS = 6;

  // Frame abort of the inline build
  localparam integer ABORT_W = 2;
  localparam [ABORT_W-1:0] ABORT_IDLE = 2'd0;
  localparam [ABORT_W-1:0] ABORT_QUIET = 2'd1;
  localparam [ABORT_W-1:0] ABORT_CLEAR = 2'd2;
  localparam [ABORT_W-1:0] ABORT_WAIT = 2'd3;
  localparam integer HOLD_W = 3;
  localparam [HOLD_W-1:0] CLEAR_LAST = 3'd1;
  localparam [HOLD_W-1:0] WAIT_LAST = 3'd3;
  localparam integer OWED_W = 8;

  input wire clk;
  input wire rst_n;

  // Stage control
  input wire ana_start;
  // Only the analysis fields of the set and record are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_SET_W-1:0] ana_set;
  input wire [AMV_FRAME_W-1:0] ana_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_AXI_ADDR_W-1:0] cfg_scratch;
  input wire bin_start_allowed;
  output reg ana_done;
  output reg ana_truncated;
  output reg ana_scene_cut;
  output reg [COUNT_W-1:0] ana_matches;

  // Each build reads only its own frame source
  /* verilator lint_off UNUSEDSIGNAL */

  // Read client (memory-to-memory build)
  output wire rd_arvalid;
  input wire rd_arready;
  output wire [AMV_AXI_ADDR_W-1:0] rd_araddr;
  output wire [AMV_AXI_LEN_W-1:0] rd_arlen;
  input wire rd_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [AMV_AXI_RESP_W-1:0] rd_rresp;

  // Frame stream (inline build). vid_ready is the stream's own ready, high when every consumer
  // takes the pixel, and vid_accept is this stage's share of it.
  input wire vid_valid;
  input wire vid_ready;
  output wire vid_accept;
  input wire [AMV_VID_DATA_W-1:0] vid_data;
  input wire vid_sof;
  input wire vid_eol;
  input wire vid_frame_end;
  input wire vid_truncated;
  input wire vid_frame_abort;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write clients of the two binners
  output wire binl_aw_valid;
  input wire binl_aw_ready;
  output wire [AMV_AXI_ADDR_W-1:0] binl_aw_addr;
  output wire [AMV_AXI_LEN_W-1:0] binl_aw_len;
  output wire binl_w_valid;
  input wire binl_w_ready;
  output wire [AMV_AXI_DATA_W-1:0] binl_w_data;
  output wire [AMV_AXI_STRB_W-1:0] binl_w_strb;
  input wire binl_b_valid;
  input wire [AMV_AXI_RESP_W-1:0] binl_b_resp;
  output wire binr_aw_valid;
  input wire binr_aw_ready;
  output wire [AMV_AXI_ADDR_W-1:0] binr_aw_addr;
  output wire [AMV_AXI_LEN_W-1:0] binr_aw_len;
  output wire binr_w_valid;
  input wire binr_w_ready;
  output wire [AMV_AXI_DATA_W-1:0] binr_w_data;
  output wire [AMV_AXI_STRB_W-1:0] binr_w_strb;
  input wire binr_b_valid;
  input wire [AMV_AXI_RESP_W-1:0] binr_b_resp;

  // Map store writes of the saliency unit
  output wire map_wr_valid;
  input wire map_wr_ready;
  output wire map_wr_set;
  output wire map_wr_view;
  output wire [AMV_VERTEX_W-1:0] map_wr_vertex;
  output wire [AMV_MAP_W-1:0] map_wr_saliency;
  output wire [AMV_MAP_W-1:0] map_wr_edge;

  reg busy;
  reg start_q;
  reg [ENDS-1:0] ended;
  reg error_seen;
  reg cut_seen;
  reg [COUNT_W-1:0] match_total;

  // Frame abort
  wire unit_rst_n;
  wire abort_idle;
  wire abort_done;
  wire bin_allowed;
  wire cut_abort;
  wire sal_map_valid;
  wire sal_map_ready;
  wire binl_b_pass;
  wire binr_b_pass;
  reg map_offer_q;
  wire map_open;

  // Whole register words, of which only the fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] in_size;
  wire [31:0] in_format;
  wire [31:0] ana_step;
  wire [31:0] grid_size;
  wire [31:0] grid_step;
  wire [31:0] grid_recip;
  wire [31:0] feat_cfg;
  wire [31:0] match_cfg;
  wire [31:0] match_range;
  wire [31:0] scene_cut_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // The frame address is read by the memory-to-memory build only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMV_AXI_ADDR_W-1:0] in_addr;
  wire [AMV_DESC_STRIDE_W-1:0] in_stride;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bin_set;

  // Frame stream gate of the inline build, tied off in the other build where only the checker
  // reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire gate_open;
  wire go_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  wire fetch_done;
  wire fetch_error;
  wire fr_valid;
  wire fr_ready;
  wire [AMV_VID_DATA_W-1:0] fr_data;
  wire fr_sof;
  wire fr_eol;
  wire up_valid;
  wire up_ready;
  wire [UP_W-1:0] up_data;
  wire pix_valid;
  wire pix_ready;
  wire [AMV_APIX_W-1:0] pix_data;
  reg pix_feat_taken;
  reg pix_sal_taken;
  wire pix_feat_in_valid;
  wire pix_feat_in_ready;
  wire pix_sal_in_valid;
  wire pix_sal_in_ready;
  wire feat_pix_valid;
  wire feat_pix_ready;
  wire [AMV_APIX_W-1:0] feat_pix_data;
  wire sal_pix_valid;
  wire sal_pix_ready;
  wire [AMV_APIX_W-1:0] sal_pix_data;
  wire thumb_valid;
  wire thumb_ready;
  wire [THUMB_W-1:0] thumb_data;
  wire scaler_done;
  wire feat_valid;
  wire feat_ready;
  wire [AMV_FEAT_W-1:0] feat_data;
  wire left_valid;
  wire left_ready;
  wire [AMV_MATCH_REC_W-1:0] left_data;
  wire right_valid;
  wire right_ready;
  wire [AMV_MATCH_REC_W-1:0] right_data;
  wire match_count_inc;
  wire cut_done;
  wire cut_flag;
  wire binl_done;
  wire binl_error;
  wire binr_done;
  wire binr_error;
  wire sal_done;
  wire [ENDS-1:0] end_pulse;
  wire [ENDS-1:0] ended_now;

  // Unused binner outputs, left open on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire binl_dropped;
  wire binr_dropped;
  wire [15:0] binl_count;
  wire [15:0] binr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the frame's fields
  assign in_size = ana_set[32*W_IN_SIZE+:32];
  assign in_format = ana_set[32*W_IN_FORMAT+:32];
  assign ana_step = ana_set[32*W_ANA_STEP+:32];
  assign grid_size = ana_set[32*W_GRID_SIZE+:32];
  assign grid_step = ana_set[32*W_GRID_STEP+:32];
  assign grid_recip = ana_set[32*W_GRID_RECIP+:32];
  assign feat_cfg = ana_set[32*W_FEAT_CFG+:32];
  assign match_cfg = ana_set[32*W_MATCH_CFG+:32];
  assign match_range = ana_set[32*W_MATCH_RANGE+:32];
  assign scene_cut_cfg = ana_set[32*W_SCENE_CUT+:32];
  assign in_addr = ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_ADDR_LSB+:AMV_AXI_ADDR_W];
  assign in_stride = ana_frame[AMV_FRAME_DESC_LSB+AMV_DESC_IN_STRIDE_LSB+:AMV_DESC_STRIDE_W];
  assign bin_set = ana_frame[AMV_FRAME_BIN_SET_BIT];

  // Offer a new map write only while its set may be written, and hold an offered one until taken.
  // The memory-to-memory build passes its writes straight to the map store, which holds them off.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_offer_q <= 1'b0;
    end else begin
      map_offer_q <= map_wr_valid & ~map_wr_ready;
    end
  end

  assign map_wr_valid  = sal_map_valid & (map_open | map_offer_q);
  assign sal_map_ready = map_wr_ready & (map_open | map_offer_q);

  // Start the read a cycle after the stage, so that the units see a settled set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= ana_start & ~busy;
    end
  end

  // Frame source
  generate
    if (INLINE == 0) begin : g_fetch
      amv_frame_fetch u_fetch (
          .clk          (clk),
          .rst_n        (rst_n),
          .ff_start     (start_q),
          .ff_addr      (in_addr),
          .ff_stride    (in_stride),
          .ff_view_w    (in_size[AMV_VIEW_X_W-1:0]),
          .ff_view_h    (in_size[16+:AMV_VIEW_Y_W]),
          .ff_top_bottom(in_format[AMV_FMT_TOP_BOTTOM_BIT]),
          .ff_done      (fetch_done),
          .ff_error     (fetch_error),
          .ff_arvalid   (rd_arvalid),
          .ff_arready   (rd_arready),
          .ff_araddr    (rd_araddr),
          .ff_arlen     (rd_arlen),
          .ff_rvalid    (rd_rvalid),
          .ff_rdata     (rd_rdata),
          .ff_rresp     (rd_rresp),
          .ff_out_valid (fr_valid),
          .ff_out_ready (fr_ready),
          .ff_out_data  (fr_data),
          .ff_out_sof   (fr_sof),
          .ff_out_eol   (fr_eol)
      );

      assign vid_accept  = 1'b0;
      assign gate_open   = 1'b0;
      assign go_pending  = 1'b0;

      // A frame read to its end has no abort
      assign unit_rst_n  = rst_n;
      assign abort_idle  = 1'b1;
      assign abort_done  = 1'b0;
      assign bin_allowed = bin_start_allowed;
      assign map_open    = 1'b1;
      assign binl_b_pass = binl_b_valid;
      assign binr_b_pass = binr_b_valid;
      assign cut_abort   = 1'b0;

      wire unused_abort;
      assign unused_abort = vid_frame_abort;
    end else begin : g_stream
      reg open_q;
      reg go_q;
      wire pass;
      wire drop;

      reg [ABORT_W-1:0] abort_state_q;
      reg [HOLD_W-1:0] abort_count_q;
      reg unit_clear_q;
      reg [OWED_W-1:0] binl_b_owed_q;
      reg [OWED_W-1:0] binr_b_owed_q;
      reg [OWED_W-1:0] binl_w_owed_q;
      reg [OWED_W-1:0] binr_w_owed_q;
      wire binl_aw_take;
      wire binr_aw_take;
      wire binl_w_take;
      wire binr_w_take;
      wire bins_quiet;
      reg [OWED_W-1:0] binl_stale_q;
      reg [OWED_W-1:0] binr_stale_q;

      // Pass a frame behind its own start and close at the next start of frame. A start of frame
      // waits at a closed gate until the analysis has started, which can come before or after it.
      // During an abort every pixel left of the ended frame is dropped.
      assign pass = vid_valid & abort_idle &
          ((gate_open & ~vid_sof) | (~gate_open & vid_sof & go_pending));
      assign drop = vid_valid & (~abort_idle | (~gate_open & ~vid_sof));
      assign vid_accept = (pass & fr_ready) | drop;

      assign fr_valid = pass & vid_ready;
      assign fr_data = vid_data;
      assign fr_sof = vid_sof;
      assign fr_eol = vid_eol;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q <= 1'b0;
          go_q   <= 1'b0;
        end else begin
          if (start_q) begin
            go_q <= 1'b1;
          end else if ((~gate_open & pass & vid_ready) | ~abort_idle) begin
            go_q <= 1'b0;
          end
          if ((gate_open & vid_valid & vid_sof) | ~abort_idle) begin
            open_q <= 1'b0;
          end else if (pass & vid_ready) begin
            open_q <= 1'b1;
          end
        end
      end

      assign gate_open = open_q;
      assign go_pending = go_q;

      // Take the frame end and truncation from the stream input
      assign fetch_done = busy & vid_frame_end;
      assign fetch_error = vid_truncated;

      assign rd_arvalid = 1'b0;
      assign rd_araddr = {AMV_AXI_ADDR_W{1'b0}};
      assign rd_arlen = {AMV_AXI_LEN_W{1'b0}};

      // Count the bin writes whose data or response is still owed
      assign binl_aw_take = binl_aw_valid & binl_aw_ready;
      assign binr_aw_take = binr_aw_valid & binr_aw_ready;
      assign binl_w_take = binl_w_valid & binl_w_ready;
      assign binr_w_take = binr_w_valid & binr_w_ready;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          binl_b_owed_q <= {OWED_W{1'b0}};
          binr_b_owed_q <= {OWED_W{1'b0}};
          binl_w_owed_q <= {OWED_W{1'b0}};
          binr_w_owed_q <= {OWED_W{1'b0}};
        end else begin
          binl_b_owed_q <= binl_b_owed_q + {{(OWED_W - 1) {1'b0}}, binl_aw_take} -
              {{(OWED_W - 1) {1'b0}}, binl_b_valid};
          binr_b_owed_q <= binr_b_owed_q + {{(OWED_W - 1) {1'b0}}, binr_aw_take} -
              {{(OWED_W - 1) {1'b0}}, binr_b_valid};
          binl_w_owed_q <= binl_w_owed_q + {{(OWED_W - 1) {1'b0}}, binl_aw_take} -
              {{(OWED_W - 1) {1'b0}}, binl_w_take};
          binr_w_owed_q <= binr_w_owed_q + {{(OWED_W - 1) {1'b0}}, binr_aw_take} -
              {{(OWED_W - 1) {1'b0}}, binr_w_take};
        end
      end

      // The binners may be reset once every write they issued has sent its data. The responses
      // still owed then are taken here and not passed on, so that the restarted binners count
      // only their own. One ID keeps its responses in order, so the first ones are the stale ones.
      assign bins_quiet = ~binl_aw_valid & ~binr_aw_valid &
          (binl_w_owed_q == {OWED_W{1'b0}}) & (binr_w_owed_q == {OWED_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          binl_stale_q <= {OWED_W{1'b0}};
          binr_stale_q <= {OWED_W{1'b0}};
        end else if (abort_state_q == ABORT_QUIET && bins_quiet && !map_wr_valid) begin
          binl_stale_q <= binl_b_owed_q - {{(OWED_W - 1) {1'b0}}, binl_b_valid};
          binr_stale_q <= binr_b_owed_q - {{(OWED_W - 1) {1'b0}}, binr_b_valid};
        end else begin
          binl_stale_q <= binl_stale_q - {{(OWED_W - 1) {1'b0}}, binl_b_valid & ~binl_b_pass};
          binr_stale_q <= binr_stale_q - {{(OWED_W - 1) {1'b0}}, binr_b_valid & ~binr_b_pass};
        end
      end

      assign binl_b_pass = binl_b_valid & (binl_stale_q == {OWED_W{1'b0}});
      assign binr_b_pass = binr_b_valid & (binr_stale_q == {OWED_W{1'b0}});

      // Abort an ended frame: stop new bin writes, send the data of those issued, then hold the
      // units in reset and wait, past the release of the reset, for the pixels left of the frame
      // to be dropped. The scene cut keeps its thumbnail and takes the abort instead.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          abort_state_q <= ABORT_IDLE;
          abort_count_q <= {HOLD_W{1'b0}};
          unit_clear_q  <= 1'b0;
        end else begin
          case (abort_state_q)
            ABORT_IDLE: begin
              if (vid_frame_abort && busy) begin
                abort_state_q <= ABORT_QUIET;
              end
            end
            ABORT_QUIET: begin
              if (bins_quiet && !map_wr_valid) begin
                abort_state_q <= ABORT_CLEAR;
                abort_count_q <= {HOLD_W{1'b0}};
                unit_clear_q  <= 1'b1;
              end
            end
            ABORT_CLEAR: begin
              abort_count_q <= abort_count_q + 1'b1;
              if (abort_count_q == CLEAR_LAST) begin
                abort_state_q <= ABORT_WAIT;
                abort_count_q <= {HOLD_W{1'b0}};
                unit_clear_q  <= 1'b0;
              end
            end
            default: begin
              if (abort_count_q != WAIT_LAST) begin
                abort_count_q <= abort_count_q + 1'b1;
              end else if (!vid_valid) begin
                abort_state_q <= ABORT_IDLE;
              end
            end
          endcase
        end
      end

      amv_reset_sync u_unit_reset (
          .clk        (clk),
          .rst_async_n(rst_n & ~unit_clear_q),
          .rst_sync_n (unit_rst_n)
      );

      assign abort_idle = abort_state_q == ABORT_IDLE;
      assign abort_done = (abort_state_q == ABORT_WAIT) & (abort_count_q == WAIT_LAST) & ~vid_valid;
      assign bin_allowed = bin_start_allowed & abort_idle;
      assign map_open = bin_allowed;
      assign cut_abort = ~abort_idle;
    end
  endgenerate

  amv_unpack u_unpack (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .cfg_view_w  (in_size[AMV_VIEW_X_W-1:0]),
      .up_in_valid (fr_valid),
      .up_in_ready (fr_ready),
      .up_in_data  (fr_data),
      .up_in_sof   (fr_sof),
      .up_in_eol   (fr_eol),
      .up_out_valid(up_valid),
      .up_out_ready(up_ready),
      .up_out_data (up_data)
  );

  amv_scaler u_scaler (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .cfg_view_w    (in_size[AMV_VIEW_X_W-1:0]),
      .cfg_view_h    (in_size[16+:AMV_VIEW_Y_W]),
      .cfg_small     (in_format[AMV_FMT_SMALL_ANA_BIT]),
      .cfg_step_x    (ana_step[15:0]),
      .cfg_step_y    (ana_step[31:16]),
      .cfg_grid_cols (grid_size[AMV_GRID_X_W-1:0]),
      .cfg_grid_rows (grid_size[16+:AMV_GRID_Y_W]),
      .cfg_recip_x   (grid_recip[15:0]),
      .cfg_recip_y   (grid_recip[31:16]),
      .sc_in_valid   (up_valid),
      .sc_in_ready   (up_ready),
      .sc_in_data    (up_data),
      .sc_pix_valid  (pix_valid),
      .sc_pix_ready  (pix_ready),
      .sc_pix_data   (pix_data),
      .sc_thumb_valid(thumb_valid),
      .sc_thumb_ready(thumb_ready),
      .sc_thumb_data (thumb_data),
      .sc_done       (scaler_done)
  );

  // Broadcast the analysis stream to features and saliency
  assign pix_feat_in_valid = pix_valid & ~pix_feat_taken;
  assign pix_sal_in_valid = pix_valid & ~pix_sal_taken;
  assign pix_ready = (pix_feat_in_ready | pix_feat_taken) & (pix_sal_in_ready | pix_sal_taken);

  // Remember a branch that took the pixel while the other one stalls
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      pix_feat_taken <= 1'b0;
      pix_sal_taken  <= 1'b0;
    end else begin
      pix_feat_taken <= pix_valid & ~pix_ready & (pix_feat_taken | pix_feat_in_ready);
      pix_sal_taken  <= pix_valid & ~pix_ready & (pix_sal_taken | pix_sal_in_ready);
    end
  end

  // A slice on each branch keeps both units' ready paths away from the scaler
  amv_reg_slice #(
      .WIDTH(AMV_APIX_W)
  ) u_feat_slice (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (pix_feat_in_valid),
      .in_ready (pix_feat_in_ready),
      .in_data  (pix_data),
      .out_valid(feat_pix_valid),
      .out_ready(feat_pix_ready),
      .out_data (feat_pix_data)
  );

  amv_reg_slice #(
      .WIDTH(AMV_APIX_W)
  ) u_sal_slice (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (pix_sal_in_valid),
      .in_ready (pix_sal_in_ready),
      .in_data  (pix_data),
      .out_valid(sal_pix_valid),
      .out_ready(sal_pix_ready),
      .out_data (sal_pix_data)
  );

  amv_features u_features (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .cfg_small    (in_format[AMV_FMT_SMALL_ANA_BIT]),
      .cfg_threshold(feat_cfg[15:0]),
      .cfg_cap      (feat_cfg[19:16]),
      .pix_valid    (feat_pix_valid),
      .pix_ready    (feat_pix_ready),
      .pix_data     (feat_pix_data),
      .feat_valid   (feat_valid),
      .feat_ready   (feat_ready),
      .feat_data    (feat_data)
  );

  amv_matcher u_matcher (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .cfg_threshold  (match_cfg[8:0]),
      .cfg_tolerance  (match_cfg[20:16]),
      .cfg_conf_shift (match_cfg[27:24]),
      .cfg_disp_min   (match_range[9:0]),
      .cfg_disp_max   (match_range[25:16]),
      .cfg_step_x     (ana_step[15:0]),
      .cfg_step_y     (ana_step[31:16]),
      .feat_valid     (feat_valid),
      .feat_ready     (feat_ready),
      .feat_data      (feat_data),
      .left_valid     (left_valid),
      .left_ready     (left_ready),
      .left_data      (left_data),
      .right_valid    (right_valid),
      .right_ready    (right_ready),
      .right_data     (right_data),
      .match_count_inc(match_count_inc)
  );

  amv_binner #(
      .VIEW(0)
  ) u_binner_left (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .cfg_scratch      (cfg_scratch),
      .cfg_bin_set      (bin_set),
      .cfg_grid_cols    (grid_size[AMV_GRID_X_W-1:0]),
      .cfg_grid_rows    (grid_size[16+:AMV_GRID_Y_W]),
      .cfg_recip_x      (grid_recip[15:0]),
      .cfg_recip_y      (grid_recip[31:16]),
      .bin_start_allowed(bin_allowed),
      .match_valid      (left_valid),
      .match_ready      (left_ready),
      .match_data       (left_data),
      .aw_valid         (binl_aw_valid),
      .aw_ready         (binl_aw_ready),
      .aw_addr          (binl_aw_addr),
      .aw_len           (binl_aw_len),
      .w_valid          (binl_w_valid),
      .w_ready          (binl_w_ready),
      .w_data           (binl_w_data),
      .w_strb           (binl_w_strb),
      .b_valid          (binl_b_pass),
      .b_resp           (binl_b_resp),
      .bin_done         (binl_done),
      .bin_dropped      (binl_dropped),
      .bin_error        (binl_error),
      .bin_count        (binl_count)
  );

  amv_binner #(
      .VIEW(1)
  ) u_binner_right (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .cfg_scratch      (cfg_scratch),
      .cfg_bin_set      (bin_set),
      .cfg_grid_cols    (grid_size[AMV_GRID_X_W-1:0]),
      .cfg_grid_rows    (grid_size[16+:AMV_GRID_Y_W]),
      .cfg_recip_x      (grid_recip[15:0]),
      .cfg_recip_y      (grid_recip[31:16]),
      .bin_start_allowed(bin_allowed),
      .match_valid      (right_valid),
      .match_ready      (right_ready),
      .match_data       (right_data),
      .aw_valid         (binr_aw_valid),
      .aw_ready         (binr_aw_ready),
      .aw_addr          (binr_aw_addr),
      .aw_len           (binr_aw_len),
      .w_valid          (binr_w_valid),
      .w_ready          (binr_w_ready),
      .w_data           (binr_w_data),
      .w_strb           (binr_w_strb),
      .b_valid          (binr_b_pass),
      .b_resp           (binr_b_resp),
      .bin_done         (binr_done),
      .bin_dropped      (binr_dropped),
      .bin_error        (binr_error),
      .bin_count        (binr_count)
  );

  amv_scene_cut u_scene_cut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_view_w   (in_size[AMV_VIEW_X_W-1:0]),
      .cfg_view_h   (in_size[16+:AMV_VIEW_Y_W]),
      .cfg_grid_cols(grid_size[AMV_GRID_X_W-1:0]),
      .cfg_grid_rows(grid_size[16+:AMV_GRID_Y_W]),
      .cfg_threshold(scene_cut_cfg[15:0]),
      .thumb_valid  (thumb_valid),
      .thumb_ready  (thumb_ready),
      .thumb_data   (thumb_data),
      .thumb_end    (scaler_done),
      .cut_abort    (cut_abort),
      .cut_done     (cut_done),
      .cut_flag     (cut_flag)
  );

  // Maps follow the bins' set
  amv_saliency u_saliency (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .sal_start      (start_q),
      .sal_small      (in_format[AMV_FMT_SMALL_ANA_BIT]),
      .sal_step_x     (ana_step[15:0]),
      .sal_step_y     (ana_step[31:16]),
      .sal_grid_cols  (grid_size[AMV_GRID_X_W-1:0]),
      .sal_grid_rows  (grid_size[16+:AMV_GRID_Y_W]),
      .sal_grid_step_x(grid_step[15:0]),
      .sal_grid_step_y(grid_step[31:16]),
      .sal_set        (bin_set),
      .sal_done       (sal_done),
      .sal_busy       (),
      .apix_valid     (sal_pix_valid),
      .apix_ready     (sal_pix_ready),
      .apix_data      (sal_pix_data),
      .map_wr_valid   (sal_map_valid),
      .map_wr_ready   (sal_map_ready),
      .map_wr_set     (map_wr_set),
      .map_wr_view    (map_wr_view),
      .map_wr_vertex  (map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge    (map_wr_edge)
  );

  // Finish once every unit has reported the end of the frame
  assign end_pulse = {sal_done, binr_done, binl_done, cut_done, scaler_done, fetch_done};
  assign ended_now = ended | end_pulse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      ended <= {ENDS{1'b0}};
      error_seen <= 1'b0;
      cut_seen <= 1'b0;
      match_total <= {COUNT_W{1'b0}};
      ana_done <= 1'b0;
      ana_truncated <= 1'b0;
      ana_scene_cut <= 1'b0;
      ana_matches <= {COUNT_W{1'b0}};
    end else begin
      ana_done <= 1'b0;
      if (ana_start & ~busy) begin
        busy <= 1'b1;
        ended <= {ENDS{1'b0}};
        error_seen <= 1'b0;
        cut_seen <= 1'b0;
        match_total <= {COUNT_W{1'b0}};
      end else if (busy) begin
        ended <= ended_now;
        error_seen <= error_seen | (fetch_done & fetch_error) | binl_error | binr_error;
        cut_seen <= cut_seen | (cut_done & cut_flag);
        match_total <= match_total + {{(COUNT_W - 1) {1'b0}}, match_count_inc};
        if (abort_done) begin
          busy <= 1'b0;
          ana_done <= 1'b1;
          ana_truncated <= 1'b1;
          ana_scene_cut <= 1'b0;
          ana_matches <= match_total;
        end else if (&ended_now && abort_idle) begin
          busy <= 1'b0;
          ana_done <= 1'b1;
          ana_truncated <= error_seen | (fetch_done & fetch_error) | binl_error | binr_error;
          ana_scene_cut <= cut_seen | (cut_done & cut_flag);
          ana_matches <= match_total + {{(COUNT_W - 1) {1'b0}}, match_count_inc};
        end
      end
    end
  end

endmodule
