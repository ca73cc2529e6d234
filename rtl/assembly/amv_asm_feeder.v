// Constraint assembly feeder
module amv_asm_feeder (
    clk,
    rst_n,
    feed_start,
    feed_set,
    feed_frame,
    feed_prev_slot,
    feed_prev_valid,
    feed_scratch_base,
    feed_abort,
    feed_abort_ack,
    feed_done,
    feed_busy,
    bin_arvalid,
    bin_arready,
    bin_araddr,
    bin_arlen,
    bin_rvalid,
    bin_rdata,
    bin_rlast,
    warp_arvalid,
    warp_arready,
    warp_araddr,
    warp_arlen,
    warp_rvalid,
    warp_rdata,
    warp_rlast,
    map_rd_en,
    map_rd_set,
    map_rd_vertex,
    map_rd_valid,
    map_rd_data,
    asm_start,
    asm_grid_rows,
    asm_done,
    cfg_valid,
    cfg_ready,
    cfg_data,
    data_valid,
    data_ready,
    data_data
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_fp.vh"
  `include "amv_if.vh"

  localparam integer CORES = 2;
  localparam integer DATA_W = AMV_FP_W + 3;
  localparam integer MAP_PAIR_W = 2 * AMV_MAP_W;

  input wire clk;
  input wire rst_n;
  // Start, context and end of a solve
  input wire feed_start;
  // Only the grid, weight and flag fields are read from the context
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_SET_W-1:0] feed_set;
  input wire [AMV_FRAME_W-1:0] feed_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_WARP_SLOT_W-1:0] feed_prev_slot;
  input wire feed_prev_valid;
  input wire [AMV_AXI_ADDR_W-1:0] feed_scratch_base;
  input wire feed_abort;
  output reg feed_abort_ack;
  output reg feed_done;
  output wire feed_busy;

  // Bin and previous-warp read clients
  output wire bin_arvalid;
  input wire bin_arready;
  output wire [AMV_AXI_ADDR_W-1:0] bin_araddr;
  output wire [AMV_AXI_LEN_W-1:0] bin_arlen;
  input wire bin_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] bin_rdata;
  input wire bin_rlast;
  output wire warp_arvalid;
  input wire warp_arready;
  output wire [AMV_AXI_ADDR_W-1:0] warp_araddr;
  output wire [AMV_AXI_LEN_W-1:0] warp_arlen;
  input wire warp_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] warp_rdata;
  input wire warp_rlast;

  // Map store read port
  output wire [CORES-1:0] map_rd_en;
  output wire map_rd_set;
  output wire [CORES*AMV_VERTEX_W-1:0] map_rd_vertex;
  input wire [CORES-1:0] map_rd_valid;
  input wire [CORES*MAP_PAIR_W-1:0] map_rd_data;

  // Assembly cores
  output reg [CORES-1:0] asm_start;
  output wire [AMV_GRID_Y_W-1:0] asm_grid_rows;
  input wire [CORES-1:0] asm_done;
  output wire [CORES-1:0] cfg_valid;
  input wire [CORES-1:0] cfg_ready;
  output wire [CORES*AMV_FP_W-1:0] cfg_data;
  output wire [CORES-1:0] data_valid;
  input wire [CORES-1:0] data_ready;
  output wire [CORES*DATA_W-1:0] data_data;

  // Shadow words read from the frame's register set
  localparam integer WORD_GRID_SIZE = ({16'd0, AMV_REG_GRID_SIZE} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_GRID_RECIP = ({16'd0, AMV_REG_GRID_RECIP} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_LAMBDA_T = ({16'd0, AMV_REG_LAMBDA_T} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_LAMBDA_PT = ({16'd0, AMV_REG_LAMBDA_PT} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_LAMBDA_SAL = ({16'd0, AMV_REG_LAMBDA_SAL} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_LAMBDA_EDGE = ({16'd0, AMV_REG_LAMBDA_EDGE} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;
  localparam integer WORD_ANCHOR = ({16'd0, AMV_REG_ANCHOR} - {16'd0, AMV_REG_SHADOW_FIRST}) >> 2;

  // Read buffers and output queues
  localparam integer BIN_DEPTH = 32;
  localparam integer BIN_ADDR_W = 5;
  localparam integer WARP_DEPTH = 16;
  localparam integer WARP_ADDR_W = 4;
  localparam integer CFG_DEPTH = 16;
  localparam integer CFG_ADDR_W = 4;
  localparam integer OUT_DEPTH = 32;
  localparam integer OUT_ADDR_W = 5;

  // Bin and warp regions
  localparam integer BIN_PASSES = 3;
  localparam integer WARP_PASSES = 2;
  localparam integer WARP_COLUMN_BYTES = AMV_WARP_ROWS_PADDED * 4;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETUP = 3'd1;
  localparam [STATE_W-1:0] ST_LAUNCH = 3'd2;
  localparam [STATE_W-1:0] ST_RUN = 3'd3;
  localparam [STATE_W-1:0] ST_ABORT = 3'd4;

  reg     [             STATE_W-1:0] state;
  reg                                launch;

  // Frame context
  reg     [        AMV_GRID_X_W-1:0] grid_cols;
  reg     [        AMV_GRID_Y_W-1:0] grid_rows;
  reg     [      AMV_APB_DATA_W-1:0] grid_recip;
  reg     [            AMV_FP_W-1:0] lambda_t;
  reg     [            AMV_FP_W-1:0] lambda_pt;
  reg     [            AMV_FP_W-1:0] lambda_sal;
  reg     [            AMV_FP_W-1:0] lambda_edge;
  reg     [            AMV_FP_W-1:0] anchor;
  reg                                scene_cut;
  reg                                bin_set;
  reg                                prev_valid;
  reg     [     AMV_WARP_SLOT_W-1:0] prev_slot;
  reg     [      AMV_AXI_ADDR_W-1:0] scratch_base;
  reg     [        AMV_VERTEX_W-1:0] grid_vertices;
  reg     [CORES*AMV_AXI_ADDR_W-1:0] bin_base;
  reg     [CORES*AMV_AXI_ADDR_W-1:0] warp_base;

  // Streams and word requests
  wire    [               CORES-1:0] problem_start;
  wire    [               CORES-1:0] bin_valid;
  wire    [               CORES-1:0] bin_ready;
  wire    [CORES*AMV_AXI_DATA_W-1:0] bin_data;
  wire    [               CORES-1:0] warp_valid;
  wire    [               CORES-1:0] warp_ready;
  wire    [CORES*AMV_AXI_DATA_W-1:0] warp_data;
  wire                               bin_idle;
  wire                               bin_empty;
  wire                               warp_idle;
  wire                               warp_empty;
  wire                               flushing;

  wire    [               CORES-1:0] req_valid;
  wire    [               CORES-1:0] req_grant;
  wire    [               CORES-1:0] req_dest;
  wire    [       AMV_ASM_TAG_W-1:0] req_tag        [0:CORES-1];
  wire    [      AMV_ASM_MODE_W-1:0] req_mode       [0:CORES-1];
  wire    [            AMV_FP_W-1:0] req_value      [0:CORES-1];
  wire    [           AMV_MAP_W-1:0] req_scale      [0:CORES-1];
  wire    [    AMV_MATCH_CONF_W-1:0] req_conf       [0:CORES-1];
  wire    [         AMV_COORD_W-1:0] req_pos_x      [0:CORES-1];
  wire    [         AMV_COORD_W-1:0] req_pos_y      [0:CORES-1];
  wire    [        AMV_GRID_X_W-1:0] req_col        [0:CORES-1];
  wire    [        AMV_GRID_Y_W-1:0] req_row        [0:CORES-1];
  wire    [    AMV_ASM_CORNER_W-1:0] req_corner     [0:CORES-1];
  reg                                last_grant;
  wire                               pick;

  wire                               word_valid;
  wire                               word_stream;
  wire                               word_dest;
  wire    [              DATA_W-1:0] word_data;

  // Output queue occupancy, counting words still in the datapath
  reg     [            CFG_ADDR_W:0] cfg_used       [0:CORES-1];
  reg     [            OUT_ADDR_W:0] data_used      [0:CORES-1];
  wire    [               CORES-1:0] cfg_room;
  wire    [               CORES-1:0] data_room;
  wire    [               CORES-1:0] cfg_pop;
  wire    [               CORES-1:0] data_pop;
  wire    [               CORES-1:0] cfg_out_valid;
  wire    [               CORES-1:0] data_out_valid;
  wire    [               CORES-1:0] queues_empty;

  // Core starts
  reg     [                     1:0] starts_owed    [0:CORES-1];
  reg     [               CORES-1:0] core_running;
  reg     [                     1:0] problems_done  [0:CORES-1];
  wire                               all_done;
  wire                               drained;

  integer                            c;

  // Run, abort and drain
  assign flushing = (state == ST_ABORT);
  assign feed_busy = (state != ST_IDLE);
  assign all_done = (problems_done[0] == 2'd2) & (problems_done[1] == 2'd2);
  assign drained = bin_idle & warp_idle & bin_empty & warp_empty & (&queues_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      launch         <= 1'b0;
      feed_done      <= 1'b0;
      feed_abort_ack <= 1'b0;
    end else begin
      launch         <= 1'b0;
      feed_done      <= 1'b0;
      feed_abort_ack <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (feed_start) begin
            state <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          state <= feed_abort ? ST_ABORT : ST_LAUNCH;
        end
        ST_LAUNCH: begin
          state  <= feed_abort ? ST_ABORT : ST_RUN;
          launch <= ~feed_abort;
        end
        ST_RUN: begin
          if (feed_abort) begin
            state <= ST_ABORT;
          end else if (all_done) begin
            state     <= ST_IDLE;
            feed_done <= 1'b1;
          end
        end
        ST_ABORT: begin
          if (drained) begin
            state          <= ST_IDLE;
            feed_abort_ack <= 1'b1;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Take the frame context
  always @(posedge clk) begin
    if (feed_start && state == ST_IDLE) begin
      grid_cols    <= feed_set[WORD_GRID_SIZE*32+AMV_GRID_SIZE_COLS_LSB+:AMV_GRID_SIZE_COLS_W];
      grid_rows    <= feed_set[WORD_GRID_SIZE*32+AMV_GRID_SIZE_ROWS_LSB+:AMV_GRID_SIZE_ROWS_W];
      grid_recip   <= feed_set[WORD_GRID_RECIP*32+:32];
      lambda_t     <= feed_set[WORD_LAMBDA_T*32+:32];
      lambda_pt    <= feed_set[WORD_LAMBDA_PT*32+:32];
      lambda_sal   <= feed_set[WORD_LAMBDA_SAL*32+:32];
      lambda_edge  <= feed_set[WORD_LAMBDA_EDGE*32+:32];
      anchor       <= feed_set[WORD_ANCHOR*32+:32];
      scene_cut    <= feed_frame[AMV_FRAME_SCENE_CUT_BIT];
      bin_set      <= feed_frame[AMV_FRAME_BIN_SET_BIT];
      prev_valid   <= feed_prev_valid;
      prev_slot    <= feed_prev_slot;
      scratch_base <= feed_scratch_base;
    end
  end

  // Grid size and region addresses
  always @(posedge clk) begin
    if (state == ST_SETUP) begin
      grid_vertices <= grid_cols * grid_rows;
      bin_base[39:0] <= scratch_base + AMV_SCR_BINS +
                        (bin_set ? AMV_SCR_BIN_BLOCK * 2 : 40'd0);
      bin_base[79:40] <= scratch_base + AMV_SCR_BINS +
                         (bin_set ? AMV_SCR_BIN_BLOCK * 3 : AMV_SCR_BIN_BLOCK);
      warp_base[39:0] <= scratch_base + AMV_SCR_WARP + slot_offset(prev_slot);
      warp_base[79:40] <= scratch_base + AMV_SCR_WARP + slot_offset(prev_slot) +
                          AMV_SCR_WARP_PROBLEM * 2;
    end
  end

  // Bin and previous-warp readers
  amv_asm_feed_fetch #(
      .DEPTH (BIN_DEPTH),
      .ADDR_W(BIN_ADDR_W)
  ) u_bins (
      .clk              (clk),
      .rst_n            (rst_n),
      .fetch_start      (launch),
      .fetch_base       (bin_base),
      .fetch_passes     (BIN_PASSES[1:0]),
      .fetch_pass_stride(26'd0),
      .fetch_segments   (8'd1),
      .fetch_seg_beats  (grid_vertices),
      .fetch_seg_stride (13'd0),
      .fetch_stop       (flushing),
      .fetch_idle       (bin_idle),
      .fetch_empty      (bin_empty),
      .cl_arvalid       (bin_arvalid),
      .cl_arready       (bin_arready),
      .cl_araddr        (bin_araddr),
      .cl_arlen         (bin_arlen),
      .cl_rvalid        (bin_rvalid),
      .cl_rdata         (bin_rdata),
      .cl_rlast         (bin_rlast),
      .out_valid        (bin_valid),
      .out_ready        (bin_ready),
      .out_data         (bin_data)
  );

  amv_asm_feed_fetch #(
      .DEPTH (WARP_DEPTH),
      .ADDR_W(WARP_ADDR_W)
  ) u_warp (
      .clk              (clk),
      .rst_n            (rst_n),
      .fetch_start      (launch),
      .fetch_base       (warp_base),
      .fetch_passes     (prev_valid ? WARP_PASSES[1:0] : 2'd0),
      .fetch_pass_stride(AMV_SCR_WARP_PROBLEM[25:0]),
      .fetch_segments   (grid_cols),
      .fetch_seg_beats  ({11'd0, warp_beats(grid_rows)}),
      .fetch_seg_stride (WARP_COLUMN_BYTES[12:0]),
      .fetch_stop       (flushing),
      .fetch_idle       (warp_idle),
      .fetch_empty      (warp_empty),
      .cl_arvalid       (warp_arvalid),
      .cl_arready       (warp_arready),
      .cl_araddr        (warp_araddr),
      .cl_arlen         (warp_arlen),
      .cl_rvalid        (warp_rvalid),
      .cl_rdata         (warp_rdata),
      .cl_rlast         (warp_rlast),
      .out_valid        (warp_valid),
      .out_ready        (warp_ready),
      .out_data         (warp_data)
  );

  // One word sequence per core
  genvar g;
  generate
    for (g = 0; g < CORES; g = g + 1) begin : g_core
      amv_asm_feed_stream u_stream (
          .clk          (clk),
          .rst_n        (rst_n),
          .stream_start (launch),
          .stream_flush (flushing),
          .stream_done  (),
          .problem_start(problem_start[g]),
          .grid_cols    (grid_cols),
          .grid_rows    (grid_rows),
          .grid_vertices(grid_vertices),
          .scene_cut    (scene_cut),
          .prev_valid   (prev_valid),
          .lambda_t     (lambda_t),
          .lambda_pt    (lambda_pt),
          .lambda_sal   (lambda_sal),
          .lambda_edge  (lambda_edge),
          .anchor       (anchor),
          .bin_valid    (bin_valid[g]),
          .bin_ready    (bin_ready[g]),
          .bin_data     (bin_data[g*256+:256]),
          .warp_valid   (warp_valid[g]),
          .warp_ready   (warp_ready[g]),
          .warp_data    (warp_data[g*256+:256]),
          .map_rd_en    (map_rd_en[g]),
          .map_rd_vertex(map_rd_vertex[g*15+:15]),
          .map_rd_valid (map_rd_valid[g]),
          .map_rd_data  (map_rd_data[g*32+:32]),
          .cfg_room     (cfg_room[g]),
          .data_room    (data_room[g]),
          .req_valid    (req_valid[g]),
          .req_ready    (req_grant[g]),
          .req_dest     (req_dest[g]),
          .req_tag      (req_tag[g]),
          .req_mode     (req_mode[g]),
          .req_value    (req_value[g]),
          .req_scale    (req_scale[g]),
          .req_conf     (req_conf[g]),
          .req_pos_x    (req_pos_x[g]),
          .req_pos_y    (req_pos_y[g]),
          .req_col      (req_col[g]),
          .req_row      (req_row[g]),
          .req_corner   (req_corner[g])
      );

      // Output queues toward the core
      amv_sync_fifo #(
          .WIDTH (AMV_FP_W),
          .DEPTH (CFG_DEPTH),
          .ADDR_W(CFG_ADDR_W)
      ) u_cfg_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (word_valid & (word_stream == g) & word_dest),
          .in_ready (),
          .in_data  (word_data[AMV_FP_W-1:0]),
          .out_valid(cfg_out_valid[g]),
          .out_ready(cfg_ready[g] | flushing),
          .out_data (cfg_data[g*AMV_FP_W+:AMV_FP_W]),
          .level    ()
      );

      amv_sync_fifo #(
          .WIDTH (DATA_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_data_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (word_valid & (word_stream == g) & ~word_dest),
          .in_ready (),
          .in_data  (word_data),
          .out_valid(data_out_valid[g]),
          .out_ready(data_ready[g] | flushing),
          .out_data (data_data[g*DATA_W+:DATA_W]),
          .level    ()
      );

      assign cfg_valid[g] = cfg_out_valid[g] & ~flushing;
      assign data_valid[g] = data_out_valid[g] & ~flushing;
      assign cfg_pop[g] = cfg_out_valid[g] & (cfg_ready[g] | flushing);
      assign data_pop[g] = data_out_valid[g] & (data_ready[g] | flushing);
      assign cfg_room[g] = (cfg_used[g] != CFG_DEPTH[CFG_ADDR_W:0]);
      assign data_room[g] = (data_used[g] != OUT_DEPTH[OUT_ADDR_W:0]);
      assign queues_empty[g] = (cfg_used[g] == {(CFG_ADDR_W + 1) {1'b0}}) &
                               (data_used[g] == {(OUT_ADDR_W + 1) {1'b0}});
    end
  endgenerate

  // Share the datapath between the streams, alternating when both wait
  assign req_grant[0] = req_valid[0] & (~req_valid[1] | last_grant);
  assign req_grant[1] = req_valid[1] & (~req_valid[0] | ~last_grant);
  assign pick = req_grant[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= 1'b0;
    end else if (|req_grant) begin
      last_grant <= req_grant[1];
    end
  end

  amv_asm_feed_words u_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .recip_x   (grid_recip[15:0]),
      .recip_y   (grid_recip[31:16]),
      .in_valid  (|req_grant),
      .in_stream (pick),
      .in_dest   (req_dest[pick]),
      .in_tag    (req_tag[pick]),
      .in_mode   (req_mode[pick]),
      .in_value  (req_value[pick]),
      .in_scale  (req_scale[pick]),
      .in_conf   (req_conf[pick]),
      .in_pos_x  (req_pos_x[pick]),
      .in_pos_y  (req_pos_y[pick]),
      .in_col    (req_col[pick]),
      .in_row    (req_row[pick]),
      .in_corner (req_corner[pick]),
      .out_valid (word_valid),
      .out_stream(word_stream),
      .out_dest  (word_dest),
      .out_data  (word_data)
  );

  // Reserve queue room at issue and free it when the core takes the word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CORES; c = c + 1) begin
        cfg_used[c]  <= {(CFG_ADDR_W + 1) {1'b0}};
        data_used[c] <= {(OUT_ADDR_W + 1) {1'b0}};
      end
    end else begin
      for (c = 0; c < CORES; c = c + 1) begin
        cfg_used[c] <= cfg_used[c] + {{CFG_ADDR_W{1'b0}}, req_grant[c] & req_dest[c]}
                                   - {{CFG_ADDR_W{1'b0}}, cfg_pop[c]};
        data_used[c] <= data_used[c] + {{OUT_ADDR_W{1'b0}}, req_grant[c] & ~req_dest[c]}
                                     - {{OUT_ADDR_W{1'b0}}, data_pop[c]};
      end
    end
  end

  // Start each problem once the core has finished the one before
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_start    <= {CORES{1'b0}};
      core_running <= {CORES{1'b0}};
      for (c = 0; c < CORES; c = c + 1) begin
        starts_owed[c]   <= 2'd0;
        problems_done[c] <= 2'd0;
      end
    end else begin
      for (c = 0; c < CORES; c = c + 1) begin
        asm_start[c] <= 1'b0;
        if (state != ST_RUN) begin
          core_running[c]  <= 1'b0;
          starts_owed[c]   <= 2'd0;
          problems_done[c] <= 2'd0;
        end else begin
          if (starts_owed[c] != 2'd0 && !core_running[c] && !asm_start[c]) begin
            asm_start[c]    <= 1'b1;
            core_running[c] <= 1'b1;
            starts_owed[c]  <= starts_owed[c] - 2'd1 + {1'b0, problem_start[c]};
          end else begin
            starts_owed[c] <= starts_owed[c] + {1'b0, problem_start[c]};
          end
          if (asm_done[c]) begin
            core_running[c]  <= 1'b0;
            problems_done[c] <= problems_done[c] + 2'd1;
          end
        end
      end
    end
  end

  assign asm_grid_rows = grid_rows;
  assign map_rd_set = bin_set;

  // Previous warp slot within the warp area
  function [39:0] slot_offset;
    input [1:0] slot;
    begin
      case (slot)
        2'd1: slot_offset = AMV_SCR_WARP_SLOT;
        2'd2: slot_offset = AMV_SCR_WARP_SLOT * 2;
        default: slot_offset = 40'd0;
      endcase
    end
  endfunction

  // Beats of one warp column
  function [3:0] warp_beats;
    input [6:0] rows;
    begin
      warp_beats = rows[6:3] + {3'd0, |rows[2:0]};
    end
  endfunction

endmodule
