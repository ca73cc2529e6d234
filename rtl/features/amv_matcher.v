// Greedy Hamming matcher
module amv_matcher #(
    parameter integer BANK = 16
) (
    clk,
    rst_n,
    cfg_threshold,
    cfg_tolerance,
    cfg_conf_shift,
    cfg_disp_min,
    cfg_disp_max,
    cfg_step_x,
    cfg_step_y,
    feat_valid,
    feat_ready,
    feat_data,
    left_valid,
    left_ready,
    left_data,
    right_valid,
    right_ready,
    right_data,
    match_count_inc
);

  `include "amv_if.vh"
  `include "amv_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [AMV_MATCH_CFG_THRESHOLD_W-1:0] cfg_threshold;
  input wire [AMV_MATCH_CFG_TOLERANCE_W-1:0] cfg_tolerance;
  input wire [AMV_MATCH_CFG_CONF_SHIFT_W-1:0] cfg_conf_shift;
  input wire [AMV_MATCH_RANGE_FIELD_W-1:0] cfg_disp_min;
  input wire [AMV_MATCH_RANGE_FIELD_W-1:0] cfg_disp_max;
  input wire [AMV_ANA_STEP_FIELD_W-1:0] cfg_step_x;
  input wire [AMV_ANA_STEP_FIELD_W-1:0] cfg_step_y;
  input wire feat_valid;
  output wire feat_ready;
  input wire [AMV_FEAT_W-1:0] feat_data;
  output wire left_valid;
  input wire left_ready;
  output wire [AMV_MATCH_REC_W-1:0] left_data;
  output wire right_valid;
  input wire right_ready;
  output wire [AMV_MATCH_REC_W-1:0] right_data;
  output reg match_count_inc;

  localparam integer LANE_W = $clog2(BANK);
  localparam integer DESC_W = 256;
  localparam integer ENTRY_W = DESC_W + 18;
  localparam integer INDEX_W = 9;
  localparam integer DIST_W = 9;
  localparam integer PARTS = 8;
  localparam integer PART_W = 6;
  localparam integer ROW_W = 8;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_ADDR_W = 3;
  localparam integer CONVERT_LATENCY = 3;
  localparam [INDEX_W-1:0] BANK_INDEX = BANK[INDEX_W-1:0];
  localparam [LANE_W:0] BANK_LANES = BANK[LANE_W:0];
  localparam [LANE_W:0] LANE_ONE = 1;
  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_LOAD = 3'd1;
  localparam [2:0] JOB_STREAM = 3'd2;
  localparam [2:0] JOB_DRAIN = 3'd3;
  localparam [2:0] JOB_EMIT = 3'd4;
  localparam [2:0] JOB_MARK = 3'd5;

  integer                           lane;
  integer                           part;

  // Input side bookkeeping
  reg                               running;
  reg         [          ROW_W-1:0] left_rows;
  reg         [          ROW_W-1:0] right_rows;
  reg         [        INDEX_W-1:0] left_fill;
  reg         [        INDEX_W-1:0] right_fill;
  reg         [                1:0] left_busy;
  reg         [        INDEX_W-1:0] left_count        [                0:1];
  reg         [                8:0] left_row_y        [                0:1];
  reg         [                1:0] left_first;
  reg         [        INDEX_W-1:0] right_count       [                0:3];
  reg         [                3:0] right_last;
  reg                               first_pending;

  wire                              take;
  wire                              in_view;
  wire                              in_mark;
  wire                              in_last;
  wire                              in_left;
  wire        [        ENTRY_W-1:0] in_entry;

  // Job state
  reg         [                2:0] job_state;
  reg         [          ROW_W-1:0] job_row;
  reg         [        INDEX_W-1:0] job_base;
  reg         [           LANE_W:0] job_lanes;
  reg         [           LANE_W:0] load_index;
  reg                               load_valid;
  reg         [         LANE_W-1:0] load_lane;
  reg         [                1:0] stream_pick;
  reg         [        INDEX_W-1:0] stream_index;
  reg         [                2:0] drain_count;
  reg         [           LANE_W:0] emit_lane;

  reg         [         DESC_W-1:0] bank_desc         [           0:BANK-1];
  reg         [                8:0] bank_x            [           0:BANK-1];
  reg         [                8:0] bank_y            [           0:BANK-1];
  reg         [           BANK-1:0] bank_found;
  reg         [         DIST_W-1:0] bank_best         [           0:BANK-1];
  reg         [         DIST_W-1:0] bank_second       [           0:BANK-1];
  reg         [                8:0] bank_match_x      [           0:BANK-1];
  reg         [                8:0] bank_match_y      [           0:BANK-1];

  // Candidate pipeline
  reg                               cand_valid_c1;
  reg                               cand_valid_c2;
  reg                               cand_valid_c3;
  reg         [                8:0] cand_x_c2;
  reg         [                8:0] cand_y_c2;
  reg         [                8:0] cand_x_c3;
  reg         [                8:0] cand_y_c3;
  reg         [           BANK-1:0] window_c2;
  reg         [           BANK-1:0] window_c3;
  reg         [         PART_W-1:0] part_c2           [           0:BANK-1] [0:PARTS-1];
  reg         [         DIST_W-1:0] distance_c3       [           0:BANK-1];
  reg         [         DIST_W-1:0] part_sum          [           0:BANK-1];
  reg         [         PART_W-1:0] part_count        [           0:BANK-1] [0:PARTS-1];
  reg         [           BANK-1:0] window_next;
  reg         [         DESC_W-1:0] difference;

  // Output conversion
  reg         [CONVERT_LATENCY-1:0] convert_valid;
  reg         [                1:0] convert_flags     [0:CONVERT_LATENCY-1];
  reg         [                7:0] convert_conf      [0:CONVERT_LATENCY-1];
  reg         [                8:0] issue_lx;
  reg         [                8:0] issue_ly;
  reg         [                8:0] issue_rx;
  reg         [                8:0] issue_ry;
  reg         [                7:0] issue_conf;
  reg         [                1:0] issue_flags;
  reg                               issue_valid;
  reg         [               13:0] coord_c3          [                0:3];

  wire        [        INDEX_W-1:0] job_count;
  wire                              job_first;
  wire                              job_last;
  wire        [          ROW_W-1:0] right_ahead;
  wire                              job_ready;
  wire        [                3:0] pick_row_ok;
  wire        [                1:0] pick_slot;
  // Rows hold at most 256 features, so the top bit of the sum is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        INDEX_W-1:0] load_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [                7:0] load_address;
  wire        [        INDEX_W-1:0] pick_count;
  wire                              stream_read;
  wire                              stream_done;
  wire        [        ENTRY_W-1:0] left_rd_data;
  wire        [        ENTRY_W-1:0] right_rd_data;
  wire                              load_read;
  wire        [         DESC_W-1:0] cand_desc;
  wire        [                8:0] cand_x;
  wire        [                8:0] cand_y;
  wire signed [               10:0] tolerance;
  wire        [                4:0] tolerance_clamped;
  wire                              emit_accept;
  wire        [         DIST_W-1:0] emit_margin;
  wire        [               23:0] emit_scaled;
  wire                              credit;
  wire        [                3:0] in_flight;
  wire        [      FIFO_ADDR_W:0] left_level;
  wire        [      FIFO_ADDR_W:0] right_level;
  wire        [               25:0] product           [                0:3];
  wire        [                8:0] bound_left;
  wire        [                8:0] bound_right;
  wire        [AMV_MATCH_REC_W-1:0] left_record;
  wire        [AMV_MATCH_REC_W-1:0] right_record;
  wire                              push;

  genvar coord;

  assign tolerance_clamped = (cfg_tolerance > 5'd16) ? 5'd16 : cfg_tolerance;
  assign tolerance = {6'd0, tolerance_clamped};

  // Store features by view and global tile row
  assign in_view = feat_data[AMV_FEAT_VIEW_BIT];
  assign in_mark = feat_data[AMV_FEAT_MARK_BIT];
  assign in_last = feat_data[AMV_FEAT_LAST_BIT];
  assign in_left = ~in_view;
  assign in_entry = {
    feat_data[AMV_FEAT_DESC_LSB+:DESC_W], feat_data[AMV_FEAT_Y_LSB+:9], feat_data[AMV_FEAT_X_LSB+:9]
  };
  assign feat_ready = running & ~(in_left & left_busy[left_rows[0]]);
  assign take = feat_valid & feat_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      left_rows <= {ROW_W{1'b0}};
      right_rows <= {ROW_W{1'b0}};
      left_fill <= {INDEX_W{1'b0}};
      right_fill <= {INDEX_W{1'b0}};
      left_first <= 2'b00;
      right_last <= 4'b0000;
      first_pending <= 1'b1;
    end else begin
      running <= 1'b1;
      if (take && in_left) begin
        if (in_mark) begin
          left_rows <= left_rows + 8'd1;
          left_fill <= {INDEX_W{1'b0}};
          left_first[left_rows[0]] <= first_pending;
          first_pending <= 1'b0;
        end else begin
          left_fill <= left_fill + 9'd1;
        end
      end
      if (take && in_view) begin
        if (in_mark) begin
          right_rows <= right_rows + 8'd1;
          right_fill <= {INDEX_W{1'b0}};
          right_last[right_rows[1:0]] <= in_last;
          first_pending <= in_last;
        end else begin
          right_fill <= right_fill + 9'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take && in_mark && in_left) begin
      left_count[left_rows[0]] <= left_fill;
      left_row_y[left_rows[0]] <= feat_data[AMV_FEAT_Y_LSB+:9];
    end
    if (take && in_mark && in_view) begin
      right_count[right_rows[1:0]] <= right_fill;
    end
  end

  amv_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_left (
      .clk    (clk),
      .wr_en  (take & in_left & ~in_mark),
      .wr_addr({left_rows[0], left_fill[7:0]}),
      .wr_data(in_entry),
      .rd_en  (load_read),
      .rd_addr({job_row[0], load_address}),
      .rd_data(left_rd_data)
  );

  amv_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_right (
      .clk    (clk),
      .wr_en  (take & in_view & ~in_mark),
      .wr_addr({right_rows[1:0], right_fill[7:0]}),
      .wr_data(in_entry),
      .rd_en  (stream_read),
      .rd_addr({pick_slot, stream_index[7:0]}),
      .rd_data(right_rd_data)
  );

  // A tile row is matched once the right row below it is in, or it is the last
  assign job_count = left_count[job_row[0]];
  assign job_first = left_first[job_row[0]];
  assign job_last = right_last[job_row[1:0]];
  assign right_ahead = right_rows - job_row;
  assign job_ready = left_busy[job_row[0]] &&
                     ((right_ahead >= 8'd2) || ((right_ahead == 8'd1) && job_last));

  // Candidate rows: above, same, below, and none once the stream is done
  assign pick_row_ok = {1'b0, ~job_last, 1'b1, ~job_first};
  assign pick_slot = job_row[1:0] + stream_pick - 2'd1;
  assign pick_count = pick_row_ok[stream_pick] ? right_count[pick_slot] : {INDEX_W{1'b0}};
  assign load_sum = job_base + {{(INDEX_W - LANE_W - 1) {1'b0}}, load_index};
  assign load_address = load_sum[7:0];
  assign stream_done = (stream_pick == 2'd3);
  assign stream_read = (job_state == JOB_STREAM) && !stream_done && (stream_index < pick_count);
  assign load_read = (job_state == JOB_LOAD) && ({{(INDEX_W - LANE_W - 1) {1'b0}}, load_index} < {{(INDEX_W - LANE_W - 1) {1'b0}}, job_lanes});

  assign emit_accept = (job_state == JOB_EMIT) && (emit_lane < job_lanes) &&
                       bank_found[emit_lane[LANE_W-1:0]] && (bank_best[emit_lane[LANE_W-1:0]] <= cfg_threshold);
  assign emit_margin = bank_second[emit_lane[LANE_W-1:0]] - bank_best[emit_lane[LANE_W-1:0]];
  assign emit_scaled = {15'd0, emit_margin} << cfg_conf_shift;
  assign in_flight = {3'd0, issue_valid} + {3'd0, convert_valid[0]} + {3'd0, convert_valid[1]} +
                     {3'd0, convert_valid[2]};
  assign credit = ({1'b0, left_level} + {1'b0, in_flight} < 5'd8) &&
                  ({1'b0, right_level} + {1'b0, in_flight} < 5'd8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_row <= {ROW_W{1'b0}};
      job_base <= {INDEX_W{1'b0}};
      job_lanes <= {(LANE_W + 1) {1'b0}};
      load_index <= {(LANE_W + 1) {1'b0}};
      stream_pick <= 2'd0;
      stream_index <= {INDEX_W{1'b0}};
      drain_count <= 3'd0;
      emit_lane <= {(LANE_W + 1) {1'b0}};
      left_busy <= 2'b00;
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= 1'b0;
      if (take && in_left && in_mark) begin
        left_busy[left_rows[0]] <= 1'b1;
      end
      case (job_state)
        JOB_IDLE: begin
          job_base <= {INDEX_W{1'b0}};
          if (job_ready) begin
            job_state  <= (job_count == {INDEX_W{1'b0}}) ? JOB_MARK : JOB_LOAD;
            job_lanes  <= (job_count > BANK_INDEX) ? BANK_LANES : job_count[LANE_W:0];
            load_index <= {(LANE_W + 1) {1'b0}};
          end
        end
        JOB_LOAD: begin
          if (load_read) begin
            load_index <= load_index + LANE_ONE;
          end else if (!load_valid) begin
            stream_pick <= 2'd0;
            stream_index <= {INDEX_W{1'b0}};
            job_state <= JOB_STREAM;
          end
        end
        JOB_STREAM: begin
          if (stream_done) begin
            drain_count <= 3'd0;
            job_state   <= JOB_DRAIN;
          end else if (stream_read) begin
            stream_index <= stream_index + 9'd1;
          end else begin
            stream_pick  <= stream_pick + 2'd1;
            stream_index <= {INDEX_W{1'b0}};
          end
        end
        JOB_DRAIN: begin
          drain_count <= drain_count + 3'd1;
          if (drain_count == 3'd4) begin
            emit_lane <= {(LANE_W + 1) {1'b0}};
            job_state <= JOB_EMIT;
          end
        end
        JOB_EMIT: begin
          if (emit_lane >= job_lanes) begin
            if (job_base + {{(INDEX_W - LANE_W - 1) {1'b0}}, job_lanes} < job_count) begin
              job_base <= job_base + {{(INDEX_W - LANE_W - 1) {1'b0}}, job_lanes};
              job_lanes <= (job_count - job_base - {{(INDEX_W - LANE_W - 1) {1'b0}}, job_lanes} > BANK_INDEX) ? BANK_LANES :
                           job_count[LANE_W:0] - job_base[LANE_W:0] - job_lanes;
              load_index <= {(LANE_W + 1) {1'b0}};
              job_state <= JOB_LOAD;
            end else begin
              job_state <= JOB_MARK;
            end
          end else if (!emit_accept) begin
            emit_lane <= emit_lane + LANE_ONE;
          end else if (credit) begin
            issue_valid <= 1'b1;
            emit_lane   <= emit_lane + LANE_ONE;
          end
        end
        default: begin
          if (credit) begin
            issue_valid <= 1'b1;
            left_busy[job_row[0]] <= 1'b0;
            job_row <= job_row + 8'd1;
            job_state <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  // Load the bank one left feature a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_lane  <= {LANE_W{1'b0}};
    end else begin
      load_valid <= load_read;
      load_lane  <= load_index[LANE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      bank_desc[load_lane] <= left_rd_data[ENTRY_W-1:18];
      bank_y[load_lane] <= left_rd_data[17:9];
      bank_x[load_lane] <= left_rd_data[8:0];
    end
  end

  // Distance and window of each lane against the streamed candidate
  assign cand_desc = right_rd_data[ENTRY_W-1:18];
  assign cand_y = right_rd_data[17:9];
  assign cand_x = right_rd_data[8:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_c1 <= 1'b0;
      cand_valid_c2 <= 1'b0;
      cand_valid_c3 <= 1'b0;
    end else begin
      cand_valid_c1 <= stream_read;
      cand_valid_c2 <= cand_valid_c1;
      cand_valid_c3 <= cand_valid_c2;
    end
  end

  always @* begin
    for (lane = 0; lane < BANK; lane = lane + 1) begin
      difference = bank_desc[lane] ^ cand_desc;
      for (part = 0; part < PARTS; part = part + 1) begin
        part_count[lane][part] = popcount32(difference[32*part+:32]);
      end
      window_next[lane] = in_window(bank_x[lane], bank_y[lane], cand_x, cand_y, tolerance,
                                    cfg_disp_min, cfg_disp_max);
      part_sum[lane] = {DIST_W{1'b0}};
      for (part = 0; part < PARTS; part = part + 1) begin
        part_sum[lane] = part_sum[lane] + {3'd0, part_c2[lane][part]};
      end
    end
  end

  always @(posedge clk) begin
    cand_x_c2 <= cand_x;
    cand_y_c2 <= cand_y;
    cand_x_c3 <= cand_x_c2;
    cand_y_c3 <= cand_y_c2;
    window_c2 <= window_next;
    window_c3 <= window_c2;
    for (lane = 0; lane < BANK; lane = lane + 1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        part_c2[lane][part] <= part_count[lane][part];
      end
      distance_c3[lane] <= part_sum[lane];
    end
  end

  // Keep the best and the second-best distance per lane
  always @(posedge clk) begin
    if (job_state == JOB_LOAD) begin
      bank_found <= {BANK{1'b0}};
    end else if (cand_valid_c3) begin
      for (lane = 0; lane < BANK; lane = lane + 1) begin
        if (window_c3[lane]) begin
          if (!bank_found[lane]) begin
            bank_found[lane] <= 1'b1;
            bank_best[lane] <= distance_c3[lane];
            bank_second[lane] <= 9'd256;
            bank_match_x[lane] <= cand_x_c3;
            bank_match_y[lane] <= cand_y_c3;
          end else if (distance_c3[lane] < bank_best[lane]) begin
            bank_second[lane] <= bank_best[lane];
            bank_best[lane] <= distance_c3[lane];
            bank_match_x[lane] <= cand_x_c3;
            bank_match_y[lane] <= cand_y_c3;
          end else if (distance_c3[lane] < bank_second[lane]) begin
            bank_second[lane] <= distance_c3[lane];
          end
        end
      end
    end
  end

  function automatic [PART_W-1:0] popcount32;
    input [31:0] value;
    integer b;
    begin
      popcount32 = {PART_W{1'b0}};
      for (b = 0; b < 32; b = b + 1) begin
        popcount32 = popcount32 + {5'd0, value[b]};
      end
    end
  endfunction

  function automatic in_window;
    input [8:0] left_x;
    input [8:0] left_y;
    input [8:0] right_x;
    input [8:0] right_y;
    input signed [10:0] rise_limit;
    input [9:0] disparity_min;
    input [9:0] disparity_max;
    reg signed [10:0] rise;
    reg signed [10:0] disparity;
    begin
      rise = $signed({2'b00, right_y}) - $signed({2'b00, left_y});
      disparity = $signed({2'b00, left_x}) - $signed({2'b00, right_x});
      in_window = (rise <= rise_limit) && (rise >= -rise_limit) &&
          (disparity >= $signed({disparity_min[9], disparity_min})) &&
          (disparity <= $signed({disparity_max[9], disparity_max}));
    end
  endfunction

  // Issue a match or the row marker toward the conversion
  assign bound_left = left_row_y[job_row[0]] + 9'd16;
  assign bound_right = (bound_left > {4'd0, tolerance_clamped}) ?
                       bound_left - {4'd0, tolerance_clamped} : 9'd0;

  always @(posedge clk) begin
    if (job_state == JOB_MARK) begin
      issue_lx <= 9'd0;
      issue_ly <= bound_left;
      issue_rx <= 9'd0;
      issue_ry <= bound_right;
      issue_conf <= 8'd0;
      issue_flags <= {job_last, 1'b1};
    end else begin
      issue_lx <= bank_x[emit_lane[LANE_W-1:0]];
      issue_ly <= bank_y[emit_lane[LANE_W-1:0]];
      issue_rx <= bank_match_x[emit_lane[LANE_W-1:0]];
      issue_ry <= bank_match_y[emit_lane[LANE_W-1:0]];
      issue_conf <= (emit_scaled >= 24'd255) ? 8'd255 : emit_scaled[7:0] + 8'd1;
      issue_flags <= 2'b00;
    end
  end

  // Convert to view pixels, (2 x + 1) step >> 11, less half a pixel
  generate
    for (coord = 0; coord < 4; coord = coord + 1) begin : g_convert
      wire [ 9:0] doubled;
      wire [15:0] step;
      assign doubled = (coord == 0) ? {issue_lx, 1'b1} : (coord == 1) ? {issue_ly, 1'b1} :
                       (coord == 2) ? {issue_rx, 1'b1} : {issue_ry, 1'b1};
      assign step = coord[0] ? cfg_step_y : cfg_step_x;

      amv_feat_mul #(
          .A_W   (10),
          .B_W   (16),
          .SIGNED(0)
      ) u_mul (
          .clk    (clk),
          .en     (1'b1),
          .a      (doubled),
          .b      (step),
          .product(product[coord])
      );

      always @(posedge clk) begin
        if (product[coord][25:11] < 15'd2) begin
          coord_c3[coord] <= 14'd0;
        end else if (product[coord][25:11] > 15'd16385) begin
          coord_c3[coord] <= 14'h3FFF;
        end else begin
          coord_c3[coord] <= product[coord][24:11] - 14'd2;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid <= {CONVERT_LATENCY{1'b0}};
    end else begin
      convert_valid <= {convert_valid[CONVERT_LATENCY-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    convert_flags[0] <= issue_flags;
    convert_conf[0]  <= issue_conf;
    for (lane = 1; lane < CONVERT_LATENCY; lane = lane + 1) begin
      convert_flags[lane] <= convert_flags[lane-1];
      convert_conf[lane]  <= convert_conf[lane-1];
    end
  end

  // Marker records keep only the bound in source y
  assign push = convert_valid[CONVERT_LATENCY-1];
  assign left_record = convert_flags[CONVERT_LATENCY-1][0] ?
      {convert_flags[CONVERT_LATENCY-1], 36'd0, coord_c3[1], 14'd0} :
      {2'b00, convert_conf[CONVERT_LATENCY-1], coord_c3[3], coord_c3[2], coord_c3[1], coord_c3[0]};
  assign right_record = convert_flags[CONVERT_LATENCY-1][0] ?
      {convert_flags[CONVERT_LATENCY-1], 36'd0, coord_c3[3], 14'd0} :
      {2'b00, convert_conf[CONVERT_LATENCY-1], coord_c3[1], coord_c3[0], coord_c3[3], coord_c3[2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_count_inc <= 1'b0;
    end else begin
      match_count_inc <= push & ~convert_flags[CONVERT_LATENCY-1][0];
    end
  end

  amv_sync_fifo #(
      .WIDTH (AMV_MATCH_REC_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_left_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (),
      .in_data  (left_record),
      .out_valid(left_valid),
      .out_ready(left_ready),
      .out_data (left_data),
      .level    (left_level)
  );

  amv_sync_fifo #(
      .WIDTH (AMV_MATCH_REC_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_right_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (),
      .in_data  (right_record),
      .out_valid(right_valid),
      .out_ready(right_ready),
      .out_data (right_data),
      .level    (right_level)
  );

endmodule
