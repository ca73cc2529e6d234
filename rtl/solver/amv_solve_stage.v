// Warp solve stage
module amv_solve_stage (
    clk,
    rst_n,
    scratch_base,
    solve_start,
    solve_set,
    solve_frame,
    solve_warp_slot,
    solve_prev_slot,
    solve_prev_valid,
    solve_done,
    solve_failed,
    solve_busy,
    solve_abort_req,
    solve_abort_ack,
    solve_cycles,
    solve_cycles_load,
    bin_set_busy,
    prog_wr_en,
    prog_wr_addr,
    prog_wr_data,
    map_wr_valid,
    map_wr_ready,
    map_wr_set,
    map_wr_view,
    map_wr_vertex,
    map_wr_saliency,
    map_wr_edge,
    rd_arvalid,
    rd_arready,
    rd_araddr,
    rd_arlen,
    rd_rvalid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    wr_awvalid,
    wr_awready,
    wr_awaddr,
    wr_awlen,
    wr_wvalid,
    wr_wready,
    wr_wdata,
    wr_wstrb,
    wr_bvalid,
    wr_bresp
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_fp.vh"
  `include "amv_if.vh"

  localparam integer ENGINES = 2;
  localparam integer CORES = 2;
  localparam integer RD_CLIENTS = 4;
  localparam integer WR_CLIENTS = 4;
  localparam integer DATA_W = AMV_FP_W + 3;
  localparam integer MAP_PAIR_W = 2 * AMV_MAP_W;
  localparam integer PAGE_W = AMV_AXI_ADDR_W - 12;
  localparam integer COUNT_W = AMV_CNT_W;

  // Read client slots, in the arbiter's order from AMV_RID_SOLVER0 up
  localparam integer RD_SOLVER0 = 0;
  localparam integer RD_BINS = 2;
  localparam integer RD_WARP = 3;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETUP = 3'd1;
  localparam [STATE_W-1:0] ST_RUN = 3'd2;
  localparam [STATE_W-1:0] ST_ABORT = 3'd3;
  localparam [STATE_W-1:0] ST_CLEAR = 3'd4;

  localparam integer CLEAR_W = 3;
  localparam [CLEAR_W-1:0] CLEAR_CYCLES = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [AMV_AXI_ADDR_W-1:0] scratch_base;

  // Stage control
  input wire solve_start;
  // The feeder reads the weights, only the grid size is taken here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_SET_W-1:0] solve_set;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_FRAME_W-1:0] solve_frame;
  input wire [AMV_WARP_SLOT_W-1:0] solve_warp_slot;
  input wire [AMV_WARP_SLOT_W-1:0] solve_prev_slot;
  input wire solve_prev_valid;
  output reg solve_done;
  output reg solve_failed;
  output wire solve_busy;
  input wire solve_abort_req;
  output reg solve_abort_ack;
  output reg [COUNT_W-1:0] solve_cycles;
  output reg solve_cycles_load;
  input wire [AMV_BIN_SETS-1:0] bin_set_busy;

  // Program RAM writes
  input wire prog_wr_en;
  input wire [AMV_PROG_ADDR_W-1:0] prog_wr_addr;
  input wire [AMV_INSTR_W-1:0] prog_wr_data;

  // Map store writes
  input wire map_wr_valid;
  output wire map_wr_ready;
  input wire map_wr_set;
  input wire map_wr_view;
  input wire [AMV_VERTEX_W-1:0] map_wr_vertex;
  input wire [AMV_MAP_W-1:0] map_wr_saliency;
  input wire [AMV_MAP_W-1:0] map_wr_edge;

  // Read clients: solver 0, solver 1, feeder bins, feeder warp
  output wire [RD_CLIENTS-1:0] rd_arvalid;
  input wire [RD_CLIENTS-1:0] rd_arready;
  output wire [RD_CLIENTS*AMV_AXI_ADDR_W-1:0] rd_araddr;
  output wire [RD_CLIENTS*AMV_AXI_LEN_W-1:0] rd_arlen;
  input wire [RD_CLIENTS-1:0] rd_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [AMV_AXI_RESP_W-1:0] rd_rresp;
  input wire rd_rlast;

  // Write clients: solver 0, solver 1, warp 0, warp 1
  output wire [WR_CLIENTS-1:0] wr_awvalid;
  input wire [WR_CLIENTS-1:0] wr_awready;
  output wire [WR_CLIENTS*AMV_AXI_ADDR_W-1:0] wr_awaddr;
  output wire [WR_CLIENTS*AMV_AXI_LEN_W-1:0] wr_awlen;
  output wire [WR_CLIENTS-1:0] wr_wvalid;
  input wire [WR_CLIENTS-1:0] wr_wready;
  output wire [WR_CLIENTS*AMV_AXI_DATA_W-1:0] wr_wdata;
  output wire [WR_CLIENTS*AMV_AXI_STRB_W-1:0] wr_wstrb;
  input wire [WR_CLIENTS-1:0] wr_bvalid;
  input wire [AMV_AXI_RESP_W-1:0] wr_bresp;

  reg [STATE_W-1:0] state;
  reg [CLEAR_W-1:0] clear_count;
  reg unit_clear;
  reg mem_abort;
  reg mem_drained;
  reg solve_fail;

  // Frame context
  reg [PAGE_W-1:0] scratch_page;
  reg [AMV_WARP_SLOT_W-1:0] warp_slot;
  reg [AMV_GRID_X_W-1:0] grid_cols;
  reg [AMV_GRID_Y_W-1:0] grid_rows;
  reg [AMV_VERTEX_W-1:0] grid_vertices;
  reg [AMV_BAND_W-1:0] band;

  wire running;
  wire take_start;
  wire unit_rst_n;
  wire fail_event;
  wire feed_read_error;

  // Feeder and map store
  wire feed_busy;
  wire [CORES-1:0] map_rd_en;
  wire map_rd_set;
  wire [CORES*AMV_VERTEX_W-1:0] map_rd_vertex;
  wire [CORES-1:0] map_rd_valid;
  wire [CORES*MAP_PAIR_W-1:0] map_rd_data;
  wire [CORES-1:0] asm_start;
  wire [AMV_GRID_Y_W-1:0] asm_grid_rows;
  wire [CORES-1:0] asm_done;
  wire [CORES-1:0] asm_overflow;
  wire [CORES-1:0] cfg_valid;
  wire [CORES-1:0] cfg_ready;
  wire [CORES*AMV_FP_W-1:0] cfg_data;
  wire [CORES-1:0] data_valid;
  wire [CORES-1:0] data_ready;
  wire [CORES*DATA_W-1:0] data_data;

  // Cores to engines
  wire [CORES-1:0] col_valid;
  wire [CORES-1:0] col_ready;
  wire [CORES*AMV_ASM_COL_W-1:0] col_data;

  // Engines, memory manager and backward substitution
  wire [ENGINES-1:0] eng_start;
  wire [ENGINES-1:0] eng_busy;
  wire [ENGINES-1:0] eng_done;
  wire [ENGINES-1:0] eng_fail_pivot;
  wire [ENGINES-1:0] eng_fail_overflow;
  wire mem_abort_ack;
  wire mem_warp_done;
  wire [ENGINES-1:0] mem_read_error;
  wire [2*ENGINES-1:0] mem_write_error;
  wire [ENGINES-1:0] factor_valid;
  wire [ENGINES-1:0] factor_ready;
  wire [ENGINES-1:0] factor_buffer;
  wire [ENGINES-1:0] back_valid;
  wire [ENGINES-1:0] back_ready;
  wire [ENGINES-1:0] back_buffer;
  wire [ENGINES-1:0] rec_in_valid;
  wire [ENGINES-1:0] rec_in_ready;
  wire [ENGINES*AMV_AXI_DATA_W-1:0] rec_in_data;
  wire [ENGINES-1:0] rec_out_valid;
  wire [ENGINES-1:0] rec_out_ready;
  wire [ENGINES*AMV_AXI_DATA_W-1:0] rec_out_data;
  wire [ENGINES-1:0] bs_busy;
  wire [ENGINES-1:0] bs_done;
  wire [ENGINES-1:0] bs_overflow;
  wire [ENGINES-1:0] warp_valid;
  wire [ENGINES-1:0] warp_ready;
  wire [ENGINES*AMV_WARP_W-1:0] warp_data;

  assign running = (state == ST_RUN);
  assign take_start = solve_start && (state == ST_IDLE);
  assign solve_busy = (state != ST_IDLE);

  // Run, abort and clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      clear_count <= {CLEAR_W{1'b0}};
      unit_clear <= 1'b0;
      mem_abort <= 1'b0;
      mem_drained <= 1'b0;
      solve_done <= 1'b0;
      solve_abort_ack <= 1'b0;
    end else begin
      solve_done <= 1'b0;
      solve_abort_ack <= 1'b0;
      unit_clear <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (solve_start) begin
            state <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          state <= solve_abort_req ? ST_ABORT : ST_RUN;
          mem_abort <= solve_abort_req;
          mem_drained <= 1'b0;
        end
        ST_RUN: begin
          if (mem_warp_done) begin
            state <= ST_IDLE;
            solve_done <= 1'b1;
          end else if (solve_abort_req) begin
            state <= ST_ABORT;
            mem_abort <= 1'b1;
            mem_drained <= 1'b0;
          end
        end
        ST_ABORT: begin
          if (mem_abort_ack) begin
            mem_abort <= 1'b0;
            mem_drained <= 1'b1;
          end
          if (mem_drained && !feed_busy) begin
            state <= ST_CLEAR;
            unit_clear <= 1'b1;
            clear_count <= CLEAR_CYCLES;
          end
        end
        // The units leave reset two edges after the clear pulse, inside the count
        ST_CLEAR: begin
          if (clear_count != {CLEAR_W{1'b0}}) begin
            clear_count <= clear_count - 1'b1;
          end else begin
            state <= ST_IDLE;
            solve_abort_ack <= 1'b1;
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
    if (take_start) begin
      scratch_page <= scratch_base[AMV_AXI_ADDR_W-1:12];
      warp_slot <= solve_warp_slot;
      grid_cols <= solve_set[AMV_WORD_GRID_SIZE*32+AMV_GRID_SIZE_COLS_LSB+:AMV_GRID_SIZE_COLS_W];
      grid_rows <= solve_set[AMV_WORD_GRID_SIZE*32+AMV_GRID_SIZE_ROWS_LSB+:AMV_GRID_SIZE_ROWS_W];
    end
    if (state == ST_SETUP) begin
      grid_vertices <= grid_cols * grid_rows;
      band <= grid_rows + 1'b1;
    end
  end

  // Collect pivot failures, overflows and error responses
  assign feed_read_error = ((rd_rvalid[RD_BINS] | rd_rvalid[RD_WARP]) & rd_rresp[1]);
  assign fail_event = (|(eng_done & (eng_fail_pivot | eng_fail_overflow)))
                    | (|(asm_done & asm_overflow))
                    | (|(bs_done & bs_overflow))
                    | (|mem_read_error) | (|mem_write_error) | feed_read_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_fail <= 1'b0;
      solve_failed <= 1'b0;
    end else begin
      if (take_start) begin
        solve_fail <= 1'b0;
      end else if (solve_busy && fail_event) begin
        solve_fail <= 1'b1;
      end
      if (take_start) begin
        solve_failed <= 1'b0;
      end else if (running && mem_warp_done) begin
        solve_failed <= solve_fail | fail_event;
      end
    end
  end

  // Count cycles from the start to the last warp response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_cycles <= {COUNT_W{1'b0}};
      solve_cycles_load <= 1'b0;
    end else begin
      solve_cycles_load <= running && mem_warp_done;
      if (take_start) begin
        solve_cycles <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (((state == ST_SETUP) || running) && (solve_cycles != {COUNT_W{1'b1}})) begin
        solve_cycles <= solve_cycles + 1'b1;
      end
    end
  end

  // Hold the cores, engines and backward substitution in reset for a few
  // cycles after an abort has drained. None of them has an abort of its own,
  // and the reset empties their FIFOs, scoreboards and pipelines at once.
  amv_reset_sync u_unit_reset (
      .clk        (clk),
      .rst_async_n(rst_n & ~unit_clear),
      .rst_sync_n (unit_rst_n)
  );

  // Saliency and edge samples
  amv_map_store u_map_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_set_busy   (bin_set_busy),
      .map_wr_valid   (map_wr_valid),
      .map_wr_ready   (map_wr_ready),
      .map_wr_set     (map_wr_set),
      .map_wr_view    (map_wr_view),
      .map_wr_vertex  (map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge    (map_wr_edge),
      .map_rd_en      (map_rd_en),
      .map_rd_set     (map_rd_set),
      .map_rd_vertex  (map_rd_vertex),
      .map_rd_valid   (map_rd_valid),
      .map_rd_data    (map_rd_data)
  );

  // Assembly feeder
  amv_asm_feeder u_feeder (
      .clk              (clk),
      .rst_n            (rst_n),
      .feed_start       (take_start),
      .feed_set         (solve_set),
      .feed_frame       (solve_frame),
      .feed_prev_slot   (solve_prev_slot),
      .feed_prev_valid  (solve_prev_valid),
      .feed_scratch_base(scratch_base),
      .feed_abort       (state == ST_ABORT),
      .feed_abort_ack   (),
      .feed_done        (),
      .feed_busy        (feed_busy),
      .bin_arvalid      (rd_arvalid[RD_BINS]),
      .bin_arready      (rd_arready[RD_BINS]),
      .bin_araddr       (rd_araddr[RD_BINS*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .bin_arlen        (rd_arlen[RD_BINS*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .bin_rvalid       (rd_rvalid[RD_BINS]),
      .bin_rdata        (rd_rdata),
      .bin_rlast        (rd_rlast),
      .warp_arvalid     (rd_arvalid[RD_WARP]),
      .warp_arready     (rd_arready[RD_WARP]),
      .warp_araddr      (rd_araddr[RD_WARP*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .warp_arlen       (rd_arlen[RD_WARP*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .warp_rvalid      (rd_rvalid[RD_WARP]),
      .warp_rdata       (rd_rdata),
      .warp_rlast       (rd_rlast),
      .map_rd_en        (map_rd_en),
      .map_rd_set       (map_rd_set),
      .map_rd_vertex    (map_rd_vertex),
      .map_rd_valid     (map_rd_valid),
      .map_rd_data      (map_rd_data),
      .asm_start        (asm_start),
      .asm_grid_rows    (asm_grid_rows),
      .asm_done         (asm_done),
      .cfg_valid        (cfg_valid),
      .cfg_ready        (cfg_ready),
      .cfg_data         (cfg_data),
      .data_valid       (data_valid),
      .data_ready       (data_ready),
      .data_data        (data_data)
  );

  // Solver memory manager
  amv_solver_mem u_solver_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .scratch_page       (scratch_page),
      .warp_slot          (warp_slot),
      .grid_rows          (grid_rows),
      .grid_cols          (grid_cols),
      .grid_vertices      (grid_vertices),
      .solve_start        (take_start),
      .abort_req          (mem_abort),
      .abort_ack          (mem_abort_ack),
      .warp_done          (mem_warp_done),
      .read_error         (mem_read_error),
      .write_error        (mem_write_error),
      .factor_start_valid (factor_valid),
      .factor_start_ready (factor_ready),
      .factor_start_buffer(factor_buffer),
      .back_start_valid   (back_valid),
      .back_start_ready   (back_ready),
      .back_start_buffer  (back_buffer),
      .ly_writing         (),
      .ly_reading         (),
      .rec_in_valid       (rec_in_valid),
      .rec_in_ready       (rec_in_ready),
      .rec_in_data        (rec_in_data),
      .rec_out_valid      (rec_out_valid),
      .rec_out_ready      (rec_out_ready),
      .rec_out_data       (rec_out_data),
      .rec_out_last       (),
      .warp_valid         (warp_valid),
      .warp_ready         (warp_ready),
      .warp_data          (warp_data),
      .cl_arvalid         (rd_arvalid[RD_SOLVER0+:ENGINES]),
      .cl_arready         (rd_arready[RD_SOLVER0+:ENGINES]),
      .cl_araddr          (rd_araddr[RD_SOLVER0*AMV_AXI_ADDR_W+:ENGINES*AMV_AXI_ADDR_W]),
      .cl_arlen           (rd_arlen[RD_SOLVER0*AMV_AXI_LEN_W+:ENGINES*AMV_AXI_LEN_W]),
      .cl_rvalid          (rd_rvalid[RD_SOLVER0+:ENGINES]),
      .cl_rdata           (rd_rdata),
      .cl_rresp           (rd_rresp),
      .cl_rlast           (rd_rlast),
      .cl_awvalid         (wr_awvalid),
      .cl_awready         (wr_awready),
      .cl_awaddr          (wr_awaddr),
      .cl_awlen           (wr_awlen),
      .cl_wvalid          (wr_wvalid),
      .cl_wready          (wr_wready),
      .cl_wdata           (wr_wdata),
      .cl_wstrb           (wr_wstrb),
      .cl_bvalid          (wr_bvalid),
      .cl_bresp           (wr_bresp)
  );

  // One assembly core, engine and backward substitution per view
  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      reg [1:0] engine_starts;
      reg [1:0] factor_sent;
      reg [1:0] engine_ends;
      reg [1:0] back_sent;

      amv_asm_core u_core (
          .clk          (clk),
          .rst_n        (unit_rst_n),
          .asm_start    (asm_start[e]),
          .asm_grid_rows(asm_grid_rows),
          .asm_busy     (),
          .asm_done     (asm_done[e]),
          .asm_overflow (asm_overflow[e]),
          .prog_wr_en   (prog_wr_en),
          .prog_wr_addr (prog_wr_addr),
          .prog_wr_data (prog_wr_data),
          .cfg_valid    (cfg_valid[e]),
          .cfg_ready    (cfg_ready[e]),
          .cfg_data     (cfg_data[e*AMV_FP_W+:AMV_FP_W]),
          .data_valid   (data_valid[e]),
          .data_ready   (data_ready[e]),
          .data_data    (data_data[e*DATA_W+:DATA_W]),
          .col_valid    (col_valid[e]),
          .col_ready    (col_ready[e]),
          .col_data     (col_data[e*AMV_ASM_COL_W+:AMV_ASM_COL_W])
      );

      // Start the second factorization as soon as the engine is free. Its
      // records wait in the engine until the memory manager takes buffer 1.
      assign eng_start[e] = running && (engine_starts != 2'd2) && !eng_busy[e];
      assign factor_valid[e] = running && (factor_sent != 2'd2);
      assign factor_buffer[e] = factor_sent[0];

      // Read a buffer back once its factorization has left the engine
      assign back_valid[e] = running && (back_sent < engine_ends) && !bs_busy[e];
      assign back_buffer[e] = back_sent[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          engine_starts <= 2'd0;
          factor_sent <= 2'd0;
          engine_ends <= 2'd0;
          back_sent <= 2'd0;
        end else if (!solve_busy) begin
          engine_starts <= 2'd0;
          factor_sent <= 2'd0;
          engine_ends <= 2'd0;
          back_sent <= 2'd0;
        end else begin
          if (eng_start[e]) begin
            engine_starts <= engine_starts + 1'b1;
          end
          if (factor_valid[e] && factor_ready[e]) begin
            factor_sent <= factor_sent + 1'b1;
          end
          if (eng_done[e]) begin
            engine_ends <= engine_ends + 1'b1;
          end
          if (back_valid[e] && back_ready[e]) begin
            back_sent <= back_sent + 1'b1;
          end
        end
      end

      amv_ldlt_engine u_engine (
          .clk          (clk),
          .rst_n        (unit_rst_n),
          .start        (eng_start[e]),
          .cfg_n        (grid_vertices),
          .cfg_p        (band),
          .busy         (eng_busy[e]),
          .done         (eng_done[e]),
          .fail_pivot   (eng_fail_pivot[e]),
          .fail_overflow(eng_fail_overflow[e]),
          .fail_column  (),
          .stall_count  (),
          .in_valid     (col_valid[e]),
          .in_ready     (col_ready[e]),
          .in_data      (col_data[e*AMV_ASM_COL_W+:AMV_ASM_COL_W]),
          .out_valid    (rec_in_valid[e]),
          .out_ready    (rec_in_ready[e]),
          .out_data     (rec_in_data[e*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .out_last     ()
      );

      amv_back_sub u_back_sub (
          .clk      (clk),
          .rst_n    (unit_rst_n),
          .start    (back_valid[e] && back_ready[e]),
          .aborting (state == ST_ABORT),
          .cfg_n    (grid_vertices),
          .cfg_p    (band),
          .busy     (bs_busy[e]),
          .done     (bs_done[e]),
          .overflow (bs_overflow[e]),
          .saturated(),
          .in_valid (rec_out_valid[e]),
          .in_ready (rec_out_ready[e]),
          .in_data  (rec_out_data[e*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
          .out_valid(warp_valid[e]),
          .out_ready(warp_ready[e]),
          .out_data (warp_data[e*AMV_WARP_W+:AMV_WARP_W]),
          .out_index()
      );
    end
  endgenerate

endmodule
