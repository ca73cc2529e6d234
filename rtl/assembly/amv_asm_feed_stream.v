// Feeder word sequence of one assembly core
module amv_asm_feed_stream (
    clk,
    rst_n,
    stream_start,
    stream_flush,
    stream_done,
    problem_start,
    grid_cols,
    grid_rows,
    grid_vertices,
    scene_cut,
    prev_valid,
    lambda_t,
    lambda_pt,
    lambda_sal,
    lambda_edge,
    anchor,
    bin_valid,
    bin_ready,
    bin_data,
    warp_valid,
    warp_ready,
    warp_data,
    map_rd_en,
    map_rd_vertex,
    map_rd_valid,
    map_rd_data,
    cfg_room,
    data_room,
    req_valid,
    req_ready,
    req_dest,
    req_tag,
    req_mode,
    req_value,
    req_scale,
    req_conf,
    req_pos_x,
    req_pos_y,
    req_col,
    req_row,
    req_corner
);

  `include "amv_sizes.vh"
  `include "amv_fp.vh"
  `include "amv_if.vh"
  `include "amv_axi.vh"

  localparam integer MAP_PAIR_W = 2 * AMV_MAP_W;

  input wire clk;
  input wire rst_n;
  input wire stream_start;
  input wire stream_flush;
  output reg stream_done;
  output reg problem_start;
  input wire [AMV_GRID_X_W-1:0] grid_cols;
  input wire [AMV_GRID_Y_W-1:0] grid_rows;
  input wire [AMV_VERTEX_W-1:0] grid_vertices;
  input wire scene_cut;
  input wire prev_valid;
  input wire [AMV_FP_W-1:0] lambda_t;
  input wire [AMV_FP_W-1:0] lambda_pt;
  input wire [AMV_FP_W-1:0] lambda_sal;
  input wire [AMV_FP_W-1:0] lambda_edge;
  input wire [AMV_FP_W-1:0] anchor;
  input wire bin_valid;
  output wire bin_ready;
  input wire [AMV_BIN_W-1:0] bin_data;
  input wire warp_valid;
  output wire warp_ready;
  input wire [AMV_AXI_DATA_W-1:0] warp_data;
  output wire map_rd_en;
  output wire [AMV_VERTEX_W-1:0] map_rd_vertex;
  input wire map_rd_valid;
  input wire [MAP_PAIR_W-1:0] map_rd_data;
  input wire cfg_room;
  input wire data_room;
  output wire req_valid;
  input wire req_ready;
  output wire req_dest;
  output reg [AMV_ASM_TAG_W-1:0] req_tag;
  output reg [AMV_ASM_MODE_W-1:0] req_mode;
  output reg [AMV_FP_W-1:0] req_value;
  output wire [AMV_MAP_W-1:0] req_scale;
  output wire [AMV_MATCH_CONF_W-1:0] req_conf;
  output wire [AMV_COORD_W-1:0] req_pos_x;
  output wire [AMV_COORD_W-1:0] req_pos_y;
  output wire [AMV_GRID_X_W-1:0] req_col;
  output wire [AMV_GRID_Y_W-1:0] req_row;
  output wire [AMV_ASM_CORNER_W-1:0] req_corner;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_COUNT = 3'd1;
  localparam [STATE_W-1:0] ST_CONFIG = 3'd2;
  localparam [STATE_W-1:0] ST_VERTEX = 3'd3;
  localparam [STATE_W-1:0] ST_END = 3'd4;
  localparam [STATE_W-1:0] ST_FLUSH = 3'd5;

  localparam [2:0] MODE_PASS = 3'd0;
  localparam [2:0] MODE_COUNT = 3'd1;
  localparam [2:0] MODE_WARP = 3'd2;
  localparam [2:0] MODE_SQUARE = 3'd3;
  localparam [2:0] MODE_WEIGHT = 3'd4;
  localparam [2:0] MODE_TARGET = 3'd5;

  localparam integer ENTRIES = AMV_MATCHES_PER_CELL;
  localparam [2:0] END_TAG = 3'd4;
  localparam [3:0] CONFIG_LAST = 4'd12;
  localparam [2:0] RECORD_LAST = 3'd4;
  localparam integer NPTS_W = 17;

  // Map reads run ahead of the loader by at least the read latency
  localparam integer AHEAD_DEPTH = 8;
  localparam integer AHEAD_PTR_W = 3;
  localparam integer AHEAD_COUNT_W = 4;
  localparam integer AHEAD_LEFT_W = AMV_VERTEX_W + 1;

  // Configuration words that need no conversion
  localparam [31:0] WORD_TWO = 32'h1980_0000;
  localparam [31:0] WORD_SEED = 32'h0780_0000;
  localparam [31:0] WORD_RING = 32'h1F80_0000;

  reg     [      STATE_W-1:0] state;
  reg                         problem_y;
  reg     [              3:0] config_index;
  reg     [       NPTS_W-1:0] npts;
  reg     [              2:0] count_add;

  // Vertex walk of the loader and of the count
  reg     [ AMV_GRID_X_W-1:0] walk_col;
  reg     [ AMV_GRID_Y_W-1:0] walk_row;
  reg     [ AMV_VERTEX_W-1:0] walk_vertex;
  reg     [ AMV_VERTEX_W-1:0] walk_left;
  wire                        walk_step;
  wire                        walk_restart;
  wire    [      ENTRIES-1:0] bin_used;
  wire                        walk_down;
  wire                        walk_across;
  wire                        count_pop;
  wire                        load_fire;

  // Map samples read ahead, both problems in one walk
  reg     [ AMV_VERTEX_W-1:0] ahead_vertex;
  reg     [ AHEAD_LEFT_W-1:0] ahead_left;
  reg     [AHEAD_COUNT_W-1:0] ahead_used;
  reg     [AHEAD_COUNT_W-1:0] ahead_flight;
  reg                         ahead_drain;
  reg     [   MAP_PAIR_W-1:0] ahead_queue  [0:AHEAD_DEPTH-1];
  reg     [  AHEAD_PTR_W-1:0] ahead_head;
  reg     [  AHEAD_PTR_W-1:0] ahead_tail;
  wire                        ahead_issue;
  wire                        ahead_push;
  wire                        ahead_ready;

  // Load stage
  reg                         load_valid;
  reg     [    AMV_BIN_W-1:0] load_bin;
  reg     [   AMV_WARP_W-1:0] load_warp;
  reg     [   MAP_PAIR_W-1:0] load_map;
  reg                         load_down;
  reg                         load_across;
  reg                         load_last;
  reg     [ AMV_GRID_X_W-1:0] load_col;
  reg     [ AMV_GRID_Y_W-1:0] load_row;
  wire    [      ENTRIES-1:0] load_mask;

  // Next vertex
  reg                         next_valid;
  reg     [    AMV_BIN_W-1:0] next_bin;
  reg     [   AMV_WARP_W-1:0] next_warp;
  reg     [    AMV_MAP_W-1:0] next_sal;
  reg     [    AMV_MAP_W-1:0] next_edge;
  reg                         next_down;
  reg                         next_across;
  reg                         next_last;
  reg     [ AMV_GRID_X_W-1:0] next_col;
  reg     [ AMV_GRID_Y_W-1:0] next_row;
  reg     [      ENTRIES-1:0] next_mask;
  reg     [              2:0] next_tag;

  // Vertex being sent
  reg                         cur_valid;
  reg     [    AMV_BIN_W-1:0] cur_bin;
  reg     [   AMV_WARP_W-1:0] cur_warp;
  reg     [    AMV_MAP_W-1:0] cur_sal;
  reg     [    AMV_MAP_W-1:0] cur_edge;
  reg                         cur_down;
  reg                         cur_across;
  reg                         cur_last;
  reg     [ AMV_GRID_X_W-1:0] cur_col;
  reg     [ AMV_GRID_Y_W-1:0] cur_row;
  reg     [      ENTRIES-1:0] cur_left;
  reg     [              2:0] cur_tag;
  reg                         cur_record;
  reg     [              1:0] cur_header;
  reg     [              2:0] cur_word;

  reg     [              1:0] entry_index;
  wire    [  AMV_MATCH_W-1:0] entry;
  wire    [  AMV_COORD_W-1:0] source;
  wire    [  AMV_COORD_W-1:0] target;
  wire    [    AMV_COORD_W:0] difference;
  wire                        no_match;
  wire                        record_end;
  wire                        vertex_end;
  wire                        take;
  wire                        cur_move;
  wire                        edge_on;

  integer                     i;

  assign take = req_valid & req_ready;

  // Walk the vertices in column-major order
  assign walk_down = (walk_row != grid_rows - 7'd1);
  assign walk_across = (walk_col != grid_cols - 8'd1);
  assign count_pop = (state == ST_COUNT) & bin_valid & (walk_left != 15'd0);
  assign load_fire = ((state == ST_CONFIG) | (state == ST_VERTEX)) & (walk_left != 15'd0) &
                     ~next_valid & ~load_valid & bin_valid & (warp_valid | ~prev_valid) &
                     ahead_ready;
  assign walk_step = count_pop | load_fire;
  assign walk_restart = stream_start | (count_pop & (walk_left == 15'd1)) |
                        (take & (state == ST_END) & ~problem_y);

  assign bin_ready = walk_step | (state == ST_FLUSH);
  assign warp_ready = (load_fire & prev_valid & ((walk_row[2:0] == 3'd7) | ~walk_down)) |
                      (state == ST_FLUSH);
  assign map_rd_en = ahead_issue;
  assign map_rd_vertex = ahead_vertex;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_col    <= 8'd0;
      walk_row    <= 7'd0;
      walk_vertex <= 15'd0;
      walk_left   <= 15'd0;
    end else if (walk_restart) begin
      walk_col    <= 8'd0;
      walk_row    <= 7'd0;
      walk_vertex <= 15'd0;
      walk_left   <= grid_vertices;
    end else if (state == ST_FLUSH) begin
      walk_left <= 15'd0;
    end else if (walk_step) begin
      walk_row    <= walk_down ? walk_row + 7'd1 : 7'd0;
      walk_col    <= walk_down ? walk_col : walk_col + 8'd1;
      walk_vertex <= walk_vertex + 15'd1;
      walk_left   <= walk_left - 15'd1;
    end
  end

  // Read the maps of both problems once the configuration words start
  assign ahead_issue = ((state == ST_CONFIG) | (state == ST_VERTEX) | (state == ST_END)) &
                       ~stream_flush & ~ahead_drain & (ahead_left != {AHEAD_LEFT_W{1'b0}}) &
                       (ahead_used != AHEAD_DEPTH[AHEAD_COUNT_W-1:0]);
  assign ahead_push = map_rd_valid & ~ahead_drain & ~stream_flush;
  assign ahead_ready = (ahead_used != ahead_flight);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_vertex <= {AMV_VERTEX_W{1'b0}};
      ahead_left   <= {AHEAD_LEFT_W{1'b0}};
    end else if (stream_flush) begin
      ahead_left <= {AHEAD_LEFT_W{1'b0}};
    end else if (stream_start) begin
      ahead_vertex <= {AMV_VERTEX_W{1'b0}};
      ahead_left   <= {grid_vertices, 1'b0};
    end else if (ahead_issue) begin
      ahead_vertex <= (ahead_vertex == grid_vertices - 15'd1) ? {AMV_VERTEX_W{1'b0}} :
                                                                ahead_vertex + 15'd1;
      ahead_left <= ahead_left - 1'b1;
    end
  end

  // Count reads in flight and samples queued; a flush empties the queue and
  // drops the reads still in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_used   <= {AHEAD_COUNT_W{1'b0}};
      ahead_flight <= {AHEAD_COUNT_W{1'b0}};
      ahead_drain  <= 1'b0;
      ahead_head   <= {AHEAD_PTR_W{1'b0}};
      ahead_tail   <= {AHEAD_PTR_W{1'b0}};
    end else begin
      ahead_flight <= ahead_flight + {{(AHEAD_COUNT_W - 1) {1'b0}}, ahead_issue} -
                      {{(AHEAD_COUNT_W - 1) {1'b0}}, map_rd_valid};
      if (stream_flush) begin
        ahead_used  <= ahead_flight - {{(AHEAD_COUNT_W - 1) {1'b0}}, map_rd_valid};
        ahead_drain <= 1'b1;
        ahead_head  <= ahead_tail;
      end else begin
        if (ahead_drain && ahead_flight == {{(AHEAD_COUNT_W - 1) {1'b0}}, map_rd_valid}) begin
          ahead_drain <= 1'b0;
        end
        ahead_used <= ahead_used + {{(AHEAD_COUNT_W - 1) {1'b0}}, ahead_issue} -
                      {{(AHEAD_COUNT_W - 1) {1'b0}}, load_fire | (ahead_drain & map_rd_valid)};
        if (ahead_push) begin
          ahead_tail <= ahead_tail + 1'b1;
        end
        if (load_fire) begin
          ahead_head <= ahead_head + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ahead_push) begin
      ahead_queue[ahead_tail] <= map_rd_data;
    end
  end

  // Count the usable matches of the view
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_add <= 3'd0;
      npts      <= {NPTS_W{1'b0}};
    end else begin
      count_add <= (count_pop & walk_down & walk_across) ? ones(bin_used) : 3'd0;
      if (stream_start) begin
        npts <= {NPTS_W{1'b0}};
      end else begin
        npts <= npts + {{(NPTS_W - 3) {1'b0}}, count_add};
      end
    end
  end

  // Sequence the problems
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      problem_y     <= 1'b0;
      config_index  <= 4'd0;
      stream_done   <= 1'b0;
      problem_start <= 1'b0;
    end else begin
      stream_done   <= 1'b0;
      problem_start <= 1'b0;
      if (stream_flush) begin
        state <= ST_FLUSH;
      end else begin
        case (state)
          ST_IDLE: begin
            if (stream_start) begin
              state     <= ST_COUNT;
              problem_y <= 1'b0;
            end
          end
          ST_COUNT: begin
            if (count_pop && walk_left == 15'd1) begin
              state         <= ST_CONFIG;
              config_index  <= 4'd0;
              problem_start <= 1'b1;
            end
          end
          ST_CONFIG: begin
            if (take) begin
              config_index <= config_index + 4'd1;
              if (config_index == CONFIG_LAST) begin
                state <= ST_VERTEX;
              end
            end
          end
          ST_VERTEX: begin
            if (take && vertex_end && cur_last) begin
              state <= ST_END;
            end
          end
          ST_END: begin
            if (take) begin
              if (problem_y) begin
                state       <= ST_IDLE;
                stream_done <= 1'b1;
              end else begin
                state         <= ST_CONFIG;
                problem_y     <= 1'b1;
                config_index  <= 4'd0;
                problem_start <= 1'b1;
              end
            end
          end
          default: begin
            state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // Pick the previous-warp word of the row and start the map read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= load_fire & ~stream_flush;
    end
  end

  always @(posedge clk) begin
    if (load_fire) begin
      load_bin    <= bin_data;
      load_warp   <= warp_data[walk_row[2:0]*32+:32];
      load_map    <= ahead_queue[ahead_head];
      load_down   <= walk_down;
      load_across <= walk_across;
      load_last   <= (walk_left == 15'd1);
      load_col    <= walk_col;
      load_row    <= walk_row;
    end
  end

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_mask
      assign bin_used[g] = |bin_data[g*AMV_MATCH_W+AMV_MATCH_CONF_LSB+:AMV_MATCH_CONF_W];
      assign load_mask[g] = (|load_bin[g*AMV_MATCH_W+AMV_MATCH_CONF_LSB+:AMV_MATCH_CONF_W]) &
                            load_down & load_across;
    end
  endgenerate

  // Hold the next vertex with its samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (stream_flush) begin
      next_valid <= 1'b0;
    end else if (load_valid) begin
      next_valid <= 1'b1;
    end else if (cur_move) begin
      next_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      next_bin    <= load_bin;
      next_warp   <= load_warp;
      next_sal    <= load_map[AMV_MAP_W-1:0];
      next_edge   <= load_map[MAP_PAIR_W-1:AMV_MAP_W];
      next_down   <= load_down;
      next_across <= load_across;
      next_last   <= load_last;
      next_col    <= load_col;
      next_row    <= load_row;
      next_mask   <= load_mask;
      next_tag    <= ones(load_mask) - ((load_mask == {ENTRIES{1'b0}}) ? 3'd0 : 3'd1);
    end
  end

  // Step through the words of the vertex
  assign no_match = (cur_left == {ENTRIES{1'b0}});
  assign record_end = cur_record & (cur_word == RECORD_LAST);
  assign vertex_end = record_end & (no_match | ((cur_left & (cur_left - 1'b1)) == {ENTRIES{1'b0}}));
  assign cur_move = next_valid & (~cur_valid | (take & (state == ST_VERTEX) & vertex_end));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      cur_record <= 1'b0;
      cur_header <= 2'd0;
      cur_word   <= 3'd0;
      cur_left   <= {ENTRIES{1'b0}};
    end else if (stream_flush) begin
      cur_valid  <= 1'b0;
      cur_record <= 1'b0;
      cur_header <= 2'd0;
      cur_word   <= 3'd0;
    end else if (cur_move) begin
      cur_valid  <= 1'b1;
      cur_record <= 1'b0;
      cur_header <= 2'd0;
      cur_word   <= 3'd0;
      cur_left   <= next_mask;
    end else if (take && state == ST_VERTEX) begin
      if (vertex_end) begin
        cur_valid <= 1'b0;
      end else if (!cur_record) begin
        cur_header <= cur_header + 2'd1;
        cur_record <= (cur_header == 2'd3);
      end else if (record_end) begin
        cur_word <= 3'd0;
        cur_left <= cur_left & (cur_left - 1'b1);
      end else begin
        cur_word <= cur_word + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (cur_move) begin
      cur_bin    <= next_bin;
      cur_warp   <= next_warp;
      cur_sal    <= next_sal;
      cur_edge   <= next_edge;
      cur_down   <= next_down;
      cur_across <= next_across;
      cur_last   <= next_last;
      cur_col    <= next_col;
      cur_row    <= next_row;
      cur_tag    <= next_tag;
    end
  end

  // Lowest entry still to send
  always @(*) begin
    entry_index = 2'd0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (cur_left[i]) begin
        entry_index = i[1:0];
      end
    end
  end

  assign entry = cur_bin[entry_index*AMV_MATCH_W+:AMV_MATCH_W];
  assign source = problem_y ? entry[AMV_MATCH_SRC_Y_LSB+:AMV_COORD_W] :
                              entry[AMV_MATCH_SRC_X_LSB+:AMV_COORD_W];
  assign target = problem_y ? entry[AMV_MATCH_TGT_Y_LSB+:AMV_COORD_W] :
                              entry[AMV_MATCH_TGT_X_LSB+:AMV_COORD_W];
  assign difference = {1'b0, target} - {1'b0, source};
  assign edge_on = problem_y ? cur_across : cur_down;

  // Form the request
  assign req_valid = ((state == ST_CONFIG) & cfg_room) |
                     ((state == ST_VERTEX) & cur_valid & data_room) |
                     ((state == ST_END) & data_room);
  assign req_dest = (state == ST_CONFIG);
  assign req_scale = (!cur_record && cur_header == 2'd2) ? cur_edge : cur_sal;
  assign req_conf = entry[AMV_MATCH_CONF_LSB+:AMV_MATCH_CONF_W];
  assign req_pos_x = entry[AMV_MATCH_SRC_X_LSB+:AMV_COORD_W];
  assign req_pos_y = entry[AMV_MATCH_SRC_Y_LSB+:AMV_COORD_W];
  assign req_col = cur_col;
  assign req_row = cur_row;
  assign req_corner = cur_word[1:0];

  always @(*) begin
    req_tag   = cur_tag;
    req_mode  = MODE_PASS;
    req_value = AMV_FP_ZERO;
    if (state == ST_CONFIG) begin
      req_tag = 3'd0;
      case (config_index)
        4'd0: req_value = scene_cut ? AMV_FP_ZERO : lambda_t;
        4'd1: req_value = lambda_pt;
        4'd2: req_value = lambda_sal;
        4'd3: req_value = problem_y ? AMV_FP_ZERO : lambda_edge;
        4'd4: req_value = problem_y ? lambda_edge : AMV_FP_ZERO;
        4'd5: req_value = anchor;
        4'd6: begin
          req_mode  = MODE_COUNT;
          req_value = {{(32 - NPTS_W) {1'b0}}, npts};
        end
        4'd7: begin
          req_mode  = MODE_COUNT;
          req_value = {17'd0, grid_vertices};
        end
        4'd9: req_value = AMV_FP_ONE;
        4'd10: req_value = WORD_TWO;
        4'd11: req_value = WORD_SEED;
        4'd12: req_value = WORD_RING;
        default: req_value = AMV_FP_ZERO;
      endcase
    end else if (state == ST_END) begin
      req_tag = END_TAG;
    end else if (!cur_record) begin
      case (cur_header)
        2'd0: req_mode = cur_down ? MODE_SQUARE : MODE_PASS;
        2'd1: req_mode = cur_across ? MODE_SQUARE : MODE_PASS;
        2'd2: req_mode = edge_on ? MODE_SQUARE : MODE_PASS;
        default: begin
          if (prev_valid) begin
            req_mode  = MODE_WARP;
            req_value = cur_warp;
          end
        end
      endcase
    end else if (!no_match) begin
      if (cur_word == RECORD_LAST) begin
        req_mode  = MODE_TARGET;
        req_value = {{(32 - AMV_COORD_W - 1) {difference[AMV_COORD_W]}}, difference};
      end else begin
        req_mode = MODE_WEIGHT;
      end
    end
  end

  function [2:0] ones;
    input [ENTRIES-1:0] mask;
    integer bit_index;
    begin
      ones = 3'd0;
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        ones = ones + {2'b00, mask[bit_index]};
      end
    end
  endfunction

endmodule
