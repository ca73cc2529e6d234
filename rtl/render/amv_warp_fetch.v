// Warp band fetch
module amv_warp_fetch #(
    parameter integer OUTSTANDING_MAX = 16
) (
    clk,
    rst_n,
    wf_start,
    wf_abort,
    wf_slot,
    wf_scratch,
    wf_grid_w,
    wf_row_last,
    wf_busy,
    wf_band_ready,
    wf_band_row,
    wf_band_wait,
    wf_band_want,
    wf_rd_en,
    wf_rd_col,
    wf_rd_view,
    wf_rd_data,
    rd_arvalid,
    rd_arready,
    rd_araddr,
    rd_arlen,
    rd_rvalid,
    rd_rdata,
    rd_rresp,
    rd_rlast
);

  `include "amv_axi.vh"
  `include "amv_sizes.vh"
  `include "amv_regs.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire wf_start;
  input wire wf_abort;
  input wire [AMV_WARP_SLOT_W-1:0] wf_slot;
  input wire [AMV_SCRATCH_PAGE_W-1:0] wf_scratch;
  input wire [AMV_GRID_X_W-1:0] wf_grid_w;
  input wire [AMV_GRID_Y_W-1:0] wf_row_last;
  output wire wf_busy;
  output wire wf_band_ready;
  output wire [AMV_GRID_Y_W-1:0] wf_band_row;
  input wire wf_band_wait;
  input wire [AMV_GRID_Y_W-1:0] wf_band_want;
  input wire wf_rd_en;
  input wire [AMV_GRID_X_W-1:0] wf_rd_col;
  input wire wf_rd_view;
  output reg [AMV_WARP_BAND_W-1:0] wf_rd_data;
  output reg rd_arvalid;
  input wire rd_arready;
  output reg [AMV_AXI_ADDR_W-1:0] rd_araddr;
  output wire [AMV_AXI_LEN_W-1:0] rd_arlen;
  input wire rd_rvalid;
  input wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  input wire [AMV_AXI_RESP_W-1:0] rd_rresp;
  input wire rd_rlast;

  localparam integer DISP_W = 24;
  localparam integer PAIR_W = 2 * DISP_W;
  localparam integer WORD_W = 32;
  localparam integer OFFSET_W = 26;
  localparam integer BANK_DEPTH = 384;
  localparam integer BANK_ADDR_W = 9;
  localparam integer COUNT_W = 5;
  localparam [OFFSET_W-1:0] WARP_BASE = 26'h270_0000;
  localparam [OFFSET_W-1:0] SLOT_STEP = 26'h05_4000;
  localparam [OFFSET_W-1:0] PROBLEM_STEP = 26'h01_5000;
  localparam [OFFSET_W-1:0] COLUMN_STEP = 26'd448;
  localparam [OFFSET_W-1:0] BEAT_STEP = 26'd32;
  localparam signed [WORD_W-1:0] DISP_MAX = (1 <<< (DISP_W - 1)) - 1;
  localparam signed [WORD_W-1:0] DISP_MIN = -(1 <<< (DISP_W - 1));

  // Band ownership, one band per buffer
  reg     [               1:0] owned;
  reg     [               1:0] filled;
  reg     [               6:0] band_row      [0:1];
  reg                          head_buf;
  wire                         band_release;

  // Issue side
  reg                          frame_active;
  reg     [               6:0] next_row;
  reg                          next_buf;
  reg                          iss_active;
  reg                          iss_two;
  reg     [               1:0] iss_problem;
  reg     [               7:0] iss_col;
  reg                          iss_second;
  reg     [      OFFSET_W-1:0] slot_off;
  reg     [      OFFSET_W-1:0] prob_off;
  reg     [      OFFSET_W-1:0] col_off;
  reg     [       COUNT_W-1:0] outstanding;
  wire                         band_go;
  wire                         iss_go;
  wire                         iss_last_col;
  wire    [      OFFSET_W-1:0] beat_off;
  wire                         beat_back;

  // Return side
  reg                          ret_buf;
  reg     [               1:0] ret_problem;
  reg     [               7:0] ret_col;
  reg                          ret_second;
  reg                          beat_valid_s1;
  reg     [AMV_AXI_DATA_W-1:0] beat_data_s1;
  reg                          beat_error_s1;
  reg     [        WORD_W-1:0] held_word;
  wire    [               2:0] ret_lane;
  wire    [               2:0] lane_next;
  wire                         ret_two;
  wire                         ret_last_beat;
  wire    [        WORD_W-1:0] word_low;
  wire    [        WORD_W-1:0] word_high;
  wire    [        WORD_W-1:0] word_first;
  wire    [        WORD_W-1:0] pair_low;
  wire    [        WORD_W-1:0] pair_high;
  wire                         pair_write;
  wire    [        PAIR_W-1:0] pair_data;
  wire    [   BANK_ADDR_W-1:0] pair_addr;
  wire    [               3:0] bank_write;

  // Read side
  wire    [   BANK_ADDR_W-1:0] even_addr;
  wire    [   BANK_ADDR_W-1:0] odd_addr;
  wire    [        PAIR_W-1:0] bank_data     [0:3];
  reg                          rd_odd_s1;
  wire    [               6:0] col_next;

  integer                      buf_index;

  function [DISP_W-1:0] clamp_disp;
    input [WORD_W-1:0] word;
    begin
      if ($signed(word) > DISP_MAX) begin
        clamp_disp = DISP_MAX[DISP_W-1:0];
      end else if ($signed(word) < DISP_MIN) begin
        clamp_disp = DISP_MIN[DISP_W-1:0];
      end else begin
        clamp_disp = word[DISP_W-1:0];
      end
    end
  endfunction

  assign rd_arlen = {AMV_AXI_LEN_W{1'b0}};
  assign wf_band_ready = filled[head_buf];
  assign wf_band_row = band_row[head_buf];
  assign wf_busy = frame_active | iss_active | (outstanding != {COUNT_W{1'b0}}) | beat_valid_s1;

  // Release the head band once the walk waits for a later row. The compare is made here, on the
  // band registers, so that no path leaves the fetch and comes back within a cycle.
  assign band_release = wf_band_wait & filled[head_buf] & (band_row[head_buf] < wf_band_want);

  // Start a band when its buffer is free
  assign band_go = frame_active & ~iss_active & ~owned[next_buf];
  assign iss_last_col = iss_col == wf_grid_w - 8'd1;
  assign iss_go = iss_active & (~rd_arvalid | rd_arready) &
                  (outstanding < OUTSTANDING_MAX[COUNT_W-1:0]);
  assign beat_off = col_off + (iss_second ? BEAT_STEP : {OFFSET_W{1'b0}});
  assign beat_back = rd_rvalid & rd_rlast;

  // Walk problems, columns and beats of each band
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      next_row <= 7'd0;
      next_buf <= 1'b0;
      iss_active <= 1'b0;
      iss_two <= 1'b0;
      iss_problem <= 2'd0;
      iss_col <= 8'd0;
      iss_second <= 1'b0;
      slot_off <= {OFFSET_W{1'b0}};
      prob_off <= {OFFSET_W{1'b0}};
      col_off <= {OFFSET_W{1'b0}};
    end else begin
      if (wf_abort) begin
        frame_active <= 1'b0;
        iss_active   <= 1'b0;
      end else if (wf_start) begin
        frame_active <= 1'b1;
        next_row <= 7'd0;
        next_buf <= 1'b0;
        slot_off <= WARP_BASE + (wf_slot[0] ? SLOT_STEP : {OFFSET_W{1'b0}}) +
                    (wf_slot[1] ? {SLOT_STEP[OFFSET_W-2:0], 1'b0} : {OFFSET_W{1'b0}});
      end else if (band_go) begin
        iss_active <= 1'b1;
        iss_two <= next_row[2:0] == 3'd7;
        iss_problem <= 2'd0;
        iss_col <= 8'd0;
        iss_second <= 1'b0;
        prob_off <= slot_off + {17'd0, next_row[6:3], 5'd0};
        col_off <= slot_off + {17'd0, next_row[6:3], 5'd0};
        next_buf <= ~next_buf;
        next_row <= next_row + 7'd1;
        if (next_row == wf_row_last) begin
          frame_active <= 1'b0;
        end
      end else if (iss_go) begin
        if (iss_two & ~iss_second) begin
          iss_second <= 1'b1;
        end else begin
          iss_second <= 1'b0;
          if (iss_last_col) begin
            iss_col <= 8'd0;
            iss_problem <= iss_problem + 2'd1;
            prob_off <= prob_off + PROBLEM_STEP;
            col_off <= prob_off + PROBLEM_STEP;
            if (iss_problem == 2'd3) begin
              iss_active <= 1'b0;
            end
          end else begin
            iss_col <= iss_col + 8'd1;
            col_off <= col_off + COLUMN_STEP;
          end
        end
      end
    end
  end

  // Present each beat as a one-beat read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_arvalid <= 1'b0;
      rd_araddr  <= {AMV_AXI_ADDR_W{1'b0}};
    end else if (iss_go) begin
      rd_arvalid <= 1'b1;
      rd_araddr  <= {wf_scratch + {14'd0, beat_off[OFFSET_W-1:12]}, beat_off[11:0]};
    end else if (rd_arready) begin
      rd_arvalid <= 1'b0;
    end
  end

  // Count reads from issue to their beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {COUNT_W{1'b0}};
    end else if (iss_go & ~beat_back) begin
      outstanding <= outstanding + 1'b1;
    end else if (~iss_go & beat_back) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // Register each returning beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_error_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= rd_rvalid;
      beat_error_s1 <= (rd_rresp == AMV_AXI_RESP_SLVERR) | (rd_rresp == AMV_AXI_RESP_DECERR);
    end
  end

  always @(posedge clk) begin
    if (rd_rvalid) begin
      beat_data_s1 <= rd_rdata;
    end
  end

  // Pick the two vertex rows out of the beat
  assign ret_lane = band_row[ret_buf][2:0];
  assign lane_next = ret_lane + 3'd1;
  assign ret_two = ret_lane == 3'd7;
  assign ret_last_beat = (ret_second | ~ret_two) & (ret_col == wf_grid_w - 8'd1) &
                         (ret_problem == 2'd3);
  assign word_low = beat_error_s1 ? {WORD_W{1'b0}} : beat_data_s1[WORD_W*ret_lane+:WORD_W];
  assign word_high = beat_error_s1 ? {WORD_W{1'b0}} : beat_data_s1[WORD_W*lane_next+:WORD_W];
  assign word_first = beat_error_s1 ? {WORD_W{1'b0}} : beat_data_s1[WORD_W-1:0];
  assign pair_low = ret_two ? held_word : word_low;
  assign pair_high = ret_two ? word_first : word_high;
  assign pair_write = beat_valid_s1 & (~ret_two | ret_second);
  assign pair_data = {clamp_disp(pair_high), clamp_disp(pair_low)};
  assign pair_addr = {ret_col[7:1], ret_buf, ret_problem[1]};
  assign bank_write = {4{pair_write}} & (4'b0001 << {ret_problem[0], ret_col[0]});

  always @(posedge clk) begin
    if (beat_valid_s1 & ret_two & ~ret_second) begin
      held_word <= word_low;
    end
  end

  // Walk the return order and mark bands filled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_buf <= 1'b0;
      ret_problem <= 2'd0;
      ret_col <= 8'd0;
      ret_second <= 1'b0;
      owned <= 2'b00;
      filled <= 2'b00;
      head_buf <= 1'b0;
      for (buf_index = 0; buf_index < 2; buf_index = buf_index + 1) begin
        band_row[buf_index] <= 7'd0;
      end
    end else begin
      if (wf_start) begin
        ret_buf <= 1'b0;
        ret_problem <= 2'd0;
        ret_col <= 8'd0;
        ret_second <= 1'b0;
        owned <= 2'b00;
        filled <= 2'b00;
        head_buf <= 1'b0;
      end else begin
        if (beat_valid_s1) begin
          if (ret_two & ~ret_second) begin
            ret_second <= 1'b1;
          end else begin
            ret_second <= 1'b0;
            if (ret_col == wf_grid_w - 8'd1) begin
              ret_col <= 8'd0;
              ret_problem <= ret_problem + 2'd1;
            end else begin
              ret_col <= ret_col + 8'd1;
            end
          end
          if (ret_last_beat) begin
            ret_buf <= ~ret_buf;
          end
        end
        for (buf_index = 0; buf_index < 2; buf_index = buf_index + 1) begin
          if (band_go && (next_buf == buf_index[0])) begin
            owned[buf_index] <= 1'b1;
            band_row[buf_index] <= next_row;
          end else if (band_release && (head_buf == buf_index[0])) begin
            owned[buf_index] <= 1'b0;
          end
          if (beat_valid_s1 && ret_last_beat && (ret_buf == buf_index[0])) begin
            filled[buf_index] <= 1'b1;
          end else if (band_release && (head_buf == buf_index[0])) begin
            filled[buf_index] <= 1'b0;
          end
        end
        if (band_release) begin
          head_buf <= ~head_buf;
        end
      end
    end
  end

  // Keep even and odd columns apart, so a cell reads both its columns at once. The
  // column is the high address field, so 96 column pairs fill exactly 384 words.
  assign col_next  = wf_rd_col[7:1] + {6'd0, wf_rd_col[0]};
  assign even_addr = {col_next, head_buf, wf_rd_view};
  assign odd_addr  = {wf_rd_col[7:1], head_buf, wf_rd_view};

  always @(posedge clk) begin
    if (wf_rd_en) begin
      rd_odd_s1 <= wf_rd_col[0];
    end
  end

  // Order the columns as left then right, x then y
  always @(posedge clk) begin
    wf_rd_data <= rd_odd_s1 ? {bank_data[2], bank_data[3], bank_data[0], bank_data[1]} :
                              {bank_data[3], bank_data[2], bank_data[1], bank_data[0]};
  end

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      amv_ram_1r1w #(
          .WIDTH (PAIR_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_band (
          .clk    (clk),
          .wr_en  (bank_write[bank]),
          .wr_addr(pair_addr),
          .wr_data(pair_data),
          .rd_en  (wf_rd_en),
          .rd_addr((bank % 2 == 0) ? even_addr : odd_addr),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

endmodule
