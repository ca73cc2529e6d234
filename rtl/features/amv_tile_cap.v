// Per-tile feature cap and feature output
module amv_tile_cap (
    clk,
    rst_n,
    cfg_small,
    cfg_cap,
    en,
    in_valid,
    in_x,
    in_y,
    in_view,
    in_score,
    in_descriptor,
    feat_valid,
    feat_ready,
    feat_data
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_small;
  input wire [AMV_TILE_CAP_W-1:0] cfg_cap;
  output wire en;
  input wire in_valid;
  input wire [AMV_ANA_X_W-1:0] in_x;
  input wire [AMV_ANA_Y_W-1:0] in_y;
  input wire in_view;
  input wire [AMV_FEAT_SCORE_W-1:0] in_score;
  input wire [AMV_DESC_W-1:0] in_descriptor;
  output wire feat_valid;
  input wire feat_ready;
  output wire [AMV_FEAT_W-1:0] feat_data;

  localparam integer SCORE_W = AMV_FEAT_SCORE_W;
  localparam integer DESC_W = AMV_DESC_W;
  localparam integer SLOTS = 8;
  localparam integer PTR_W = 3;
  localparam integer ENTRY_W = SCORE_W + 8 + PTR_W;
  localparam integer COUNT_W = 4;
  localparam integer LIST_W = COUNT_W + SLOTS * ENTRY_W;
  localparam integer TILE_W = 5;
  localparam integer TILES = 32;
  localparam integer DESC_ADDR_W = 1 + 1 + TILE_W + PTR_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_ADDR_W = 2;
  localparam [1:0] EM_IDLE = 2'd0;
  localparam [1:0] EM_ENTRY = 2'd1;
  localparam [1:0] EM_MARK = 2'd2;

  integer                      slot;

  // Input beat, position of the candidate
  wire signed [           9:0] cand_x;
  wire signed [           9:0] cand_y;
  wire                         in_range_t0;
  wire                         first_t0;
  wire        [    TILE_W-1:0] tile_t0;
  wire                         parity_t0;

  reg                          valid_t1;
  reg                          view_t1;
  reg         [    TILE_W-1:0] tile_t1;
  reg                          parity_t1;
  reg                          in_range_t1;
  reg                          first_t1;
  reg                          row_start_t1;
  reg                          tile_end_t1;
  reg                          line_end_t1;
  reg                          row_end_t1;
  reg         [   SCORE_W-1:0] score_t1;
  reg         [    DESC_W-1:0] desc_t1;
  reg         [           7:0] pos_t1;

  // Working list of the current tile and its write-back
  reg         [    LIST_W-1:0] work;
  reg                          wb_valid;
  reg                          wb_view;
  reg                          wb_parity;
  reg         [    TILE_W-1:0] wb_tile;
  reg         [    LIST_W-1:0] wb_data;
  reg                          done_valid;
  reg         [           3:0] full;

  wire        [    LIST_W-1:0] list_rd_data [      0:3];
  wire        [           3:0] list_rd_en;
  wire        [           3:0] list_wr_en;
  wire        [    TILE_W-1:0] list_rd_addr [      0:3];

  reg         [    LIST_W-1:0] base;
  reg         [    LIST_W-1:0] updated;
  reg         [   COUNT_W-1:0] count;
  reg         [     SLOTS-1:0] not_below;
  reg         [   COUNT_W-1:0] place;
  reg         [     PTR_W-1:0] new_ptr;
  reg                          insert;
  reg         [   ENTRY_W-1:0] entry_old    [0:SLOTS-1];
  reg         [   ENTRY_W-1:0] entry_new    [0:SLOTS-1];
  wire                         stall;
  wire                         commit;

  // Emission
  reg         [           1:0] em_state;
  reg         [           4:0] em_row;
  reg                          em_view;
  reg         [    TILE_W-1:0] em_tile;
  reg         [   COUNT_W-1:0] em_index;
  reg                          issue_valid;
  reg                          issue_mark;
  reg                          issue_last;
  reg                          issue_view;
  reg         [           8:0] issue_x;
  reg         [           8:0] issue_y;
  reg         [   SCORE_W-1:0] issue_score;
  reg         [           3:0] full_clear;
  reg         [    TILE_W-1:0] em_read_tile;

  wire        [           4:0] last_row;
  wire        [    TILE_W-1:0] last_tile;
  wire        [   COUNT_W-1:0] cap;
  wire        [    LIST_W-1:0] em_list;
  wire        [   COUNT_W-1:0] em_count;
  wire        [   COUNT_W-1:0] em_limit;
  wire        [   ENTRY_W-1:0] em_entry;
  wire                         em_full;
  wire                         credit;
  wire                         em_list_rd;
  wire                         em_desc_rd;
  wire        [    DESC_W-1:0] desc_rd_data;
  wire        [           2:0] fifo_level;
  wire        [AMV_FEAT_W-1:0] fifo_in_data;

  genvar buffer;

  // Locate the candidate in its tile, seven pixels behind the beat
  assign cand_x = $signed({1'b0, in_x}) - 10'sd7;
  assign cand_y = $signed({1'b0, in_y}) - 10'sd7;
  assign in_range_t0 = (cand_x >= 0) && (cand_y >= 0);
  assign first_t0 = in_range_t0 && (cand_x[3:0] == 4'd0);
  assign tile_t0 = cand_x[8:4];
  assign parity_t0 = cand_y[4];

  assign last_row = cfg_small ? 5'd8 : 5'd17;
  assign last_tile = cfg_small ? 5'd15 : 5'd31;
  assign cap = (cfg_cap > 4'd8) ? 4'd8 : cfg_cap;

  // Hold the beat while its tile-row buffer still waits for emission
  assign stall = in_valid && in_range_t0 && full[{in_view, parity_t0}];
  assign en = ~stall;
  assign commit = valid_t1 && in_range_t1 && en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t1 <= 1'b0;
    end else if (en) begin
      valid_t1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      view_t1 <= in_view;
      tile_t1 <= tile_t0;
      parity_t1 <= parity_t0;
      in_range_t1 <= in_range_t0;
      first_t1 <= first_t0;
      row_start_t1 <= (cand_y[3:0] == 4'd0);
      tile_end_t1 <= (cand_x[3:0] == 4'd15);
      line_end_t1 <= (in_x == {last_tile, 4'hF});
      row_end_t1 <= (cand_y[3:0] == 4'd15) || (in_y == {last_row, 4'hF});
      score_t1 <= in_score;
      desc_t1 <= in_descriptor;
      pos_t1 <= {cand_y[3:0], cand_x[3:0]};
    end
  end

  // Tile lists, one buffer per view and tile-row parity
  generate
    for (buffer = 0; buffer < 4; buffer = buffer + 1) begin : g_list
      assign list_rd_en[buffer] =
          ((en && in_valid && first_t0 && (cand_y[3:0] != 4'd0) &&
            ({in_view, parity_t0} == buffer)) ||
           (em_list_rd && ({em_view, em_row[0]} == buffer)));
      assign list_rd_addr[buffer] = (em_list_rd && ({em_view, em_row[0]} == buffer)) ? em_read_tile :
                                    tile_t0;
      assign list_wr_en[buffer] = wb_valid && ({wb_view, wb_parity} == buffer);

      amv_ram_1r1w #(
          .WIDTH (LIST_W),
          .DEPTH (TILES),
          .ADDR_W(TILE_W)
      ) u_list (
          .clk    (clk),
          .wr_en  (list_wr_en[buffer]),
          .wr_addr(wb_tile),
          .wr_data(wb_data),
          .rd_en  (list_rd_en[buffer]),
          .rd_addr(list_rd_addr[buffer]),
          .rd_data(list_rd_data[buffer])
      );
    end
  endgenerate

  // Insert the candidate into the ranked list
  always @* begin
    if (!first_t1) begin
      base = work;
    end else if (row_start_t1) begin
      base = {LIST_W{1'b0}};
    end else begin
      base = list_rd_data[{view_t1, parity_t1}];
    end
    count = base[COUNT_W-1:0];
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      entry_old[slot] = base[COUNT_W+slot*ENTRY_W+:ENTRY_W];
      not_below[slot] = (slot < count) && (entry_old[slot][ENTRY_W-1-:SCORE_W] >= score_t1);
    end
    place = 4'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      place = place + {3'b000, not_below[slot]};
    end
    insert  = (score_t1 != {SCORE_W{1'b0}}) && (place < 4'd8);
    new_ptr = (count < 4'd8) ? count[PTR_W-1:0] : entry_old[SLOTS-1][PTR_W-1:0];
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < place) begin
        entry_new[slot] = entry_old[slot];
      end else if (slot[COUNT_W-1:0] == place) begin
        entry_new[slot] = {score_t1, pos_t1, new_ptr};
      end else begin
        entry_new[slot] = entry_old[slot-1];
      end
    end
    if (insert) begin
      updated[COUNT_W-1:0] = (count < 4'd8) ? count + 4'd1 : count;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        updated[COUNT_W+slot*ENTRY_W+:ENTRY_W] = entry_new[slot];
      end
    end else begin
      updated = base;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      work <= updated;
    end
  end

  // Write the list back at the end of its tile and mark finished tile rows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      wb_valid   <= commit && (tile_end_t1 || line_end_t1);
      done_valid <= commit && line_end_t1 && row_end_t1;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      wb_view   <= view_t1;
      wb_parity <= parity_t1;
      wb_tile   <= tile_t1;
      wb_data   <= updated;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= 4'b0000;
    end else begin
      full <= (full & ~full_clear) | (done_valid ? (4'b0001 << {wb_view, wb_parity}) : 4'b0000);
    end
  end

  // Descriptors stored by list pointer
  amv_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (1 << DESC_ADDR_W),
      .ADDR_W(DESC_ADDR_W)
  ) u_descriptors (
      .clk    (clk),
      .wr_en  (commit && insert),
      .wr_addr({view_t1, parity_t1, tile_t1, new_ptr}),
      .wr_data(desc_t1),
      .rd_en  (em_desc_rd),
      .rd_addr({em_view, em_row[0], em_tile, em_entry[PTR_W-1:0]}),
      .rd_data(desc_rd_data)
  );

  // Walk the finished tile rows, left view first
  assign em_list = list_rd_data[{em_view, em_row[0]}];
  assign em_count = em_list[COUNT_W-1:0];
  assign em_limit = (em_count < cap) ? em_count : cap;
  assign em_entry = em_list[COUNT_W+em_index[PTR_W-1:0]*ENTRY_W+:ENTRY_W];
  assign em_full = full[{em_view, em_row[0]}];
  assign credit = ({1'b0, fifo_level} + {3'b000, issue_valid}) < 4'd4;
  assign em_desc_rd = (em_state == EM_ENTRY) && (em_index < em_limit) && credit;
  assign em_list_rd = ((em_state == EM_IDLE) && em_full) ||
                      ((em_state == EM_ENTRY) && (em_index >= em_limit) && (em_tile != last_tile));

  always @* begin
    em_read_tile = (em_state == EM_IDLE) ? {TILE_W{1'b0}} : em_tile + 5'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state <= EM_IDLE;
      em_row <= 5'd0;
      em_view <= 1'b0;
      em_tile <= {TILE_W{1'b0}};
      em_index <= {COUNT_W{1'b0}};
      issue_valid <= 1'b0;
      issue_mark <= 1'b0;
      issue_last <= 1'b0;
      full_clear <= 4'b0000;
    end else begin
      issue_valid <= 1'b0;
      full_clear  <= 4'b0000;
      case (em_state)
        EM_IDLE: begin
          if (em_full) begin
            em_tile  <= {TILE_W{1'b0}};
            em_index <= {COUNT_W{1'b0}};
            em_state <= EM_ENTRY;
          end
        end
        EM_ENTRY: begin
          if (em_index < em_limit) begin
            if (credit) begin
              issue_valid <= 1'b1;
              issue_mark <= 1'b0;
              issue_last <= 1'b0;
              em_index <= em_index + 4'd1;
            end
          end else if (em_tile == last_tile) begin
            em_state <= EM_MARK;
          end else begin
            em_tile  <= em_tile + 5'd1;
            em_index <= {COUNT_W{1'b0}};
          end
        end
        default: begin
          if (credit) begin
            issue_valid <= 1'b1;
            issue_mark <= 1'b1;
            issue_last <= em_view && (em_row == last_row);
            full_clear <= 4'b0001 << {em_view, em_row[0]};
            em_view <= ~em_view;
            if (em_view) begin
              em_row <= (em_row == last_row) ? 5'd0 : em_row + 5'd1;
            end
            em_state <= EM_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (em_desc_rd || (em_state == EM_MARK)) begin
      issue_view <= em_view;
      issue_x <= (em_state == EM_MARK) ? 9'd0 : {em_tile, em_entry[PTR_W+3:PTR_W]};
      issue_y <= (em_state == EM_MARK) ? {em_row, 4'd0} : {em_row, em_entry[PTR_W+7:PTR_W+4]};
      issue_score <= (em_state == EM_MARK) ? {SCORE_W{1'b0}} : em_entry[ENTRY_W-1-:SCORE_W];
    end
  end

  // Queue records toward the matcher
  assign fifo_in_data = {
    issue_last,
    issue_mark,
    issue_view,
    issue_mark ? {DESC_W{1'b0}} : desc_rd_data,
    issue_score,
    issue_y,
    issue_x
  };

  amv_sync_fifo #(
      .WIDTH (AMV_FEAT_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_ready (),
      .in_data  (fifo_in_data),
      .out_valid(feat_valid),
      .out_ready(feat_ready),
      .out_data (feat_data),
      .level    (fifo_level)
  );

endmodule
