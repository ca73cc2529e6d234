// Window input port of one render unit
module amv_window_port #(
    parameter integer PANEL_W_MAX = 3840,
    parameter integer ADDR_W = 15,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer QUEUE_PTR_W = 2,
    parameter integer ENTRY_W = 70,
    parameter integer BANKS = 32,
    parameter integer BANK_W = 5,
    parameter integer ROWS = 48,
    parameter integer RECORDS = 4,
    parameter integer RECORD_W = 70,
    parameter integer ROW_W = 12
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        frame_start,
    input  wire                        open,
    input  wire                        in_valid,
    output wire                        in_ready,
    input  wire [         RECORDS-1:0] in_mask,
    input  wire [RECORDS*RECORD_W-1:0] in_data,
    input  wire [           BANKS-1:0] pop,
    output wire [           BANKS-1:0] head_valid,
    output wire [   BANKS*ENTRY_W-1:0] head_data,
    output wire                        take,
    output wire [         RECORDS-1:0] take_mask,
    output wire [  RECORDS*BANK_W-1:0] take_bank,
    output wire [ RECORDS*ENTRY_W-1:0] take_entry,
    output reg                         token_apply,
    output reg  [           ROW_W-1:0] token_row,
    output reg                         frame_ended,
    output reg                         expected_tag
);

  `include "amv_sizes.vh"
  `include "amv_if.vh"
  `include "amv_render.vh"

  localparam integer COLS_PER_BANK = 3 * PANEL_W_MAX / BANKS;
  localparam integer COL_W = AMV_SUBPIX_X_W;
  localparam integer GROUP_W = COL_W - BANK_W;
  localparam integer PLACE_W = 2;
  localparam integer LANE_W = 1 + BANK_W + PLACE_W + ENTRY_W;
  localparam integer ENTRY_ROW_LSB = ADDR_W + 42;
  localparam [ROW_W-1:0] FRAME_END_ROW = AMV_TOKEN_FRAME_END[ROW_W-1:0];

  `include "amv_row_slot.vh"

  function automatic [ADDR_W-1:0] bank_addr;
    input [ROW_W-1:0] row;
    input [GROUP_W-1:0] col_group;
    // The product is formed wide because a small build's address is narrower than the column
    // group, and only its low bits are kept
    // verilator lint_off UNUSEDSIGNAL
    reg [ADDR_W+GROUP_W-1:0] wide;
    // verilator lint_on UNUSEDSIGNAL
    begin
      wide = amv_row_slot(row) * COLS_PER_BANK[ADDR_W+GROUP_W-1:0] + {{ADDR_W{1'b0}}, col_group};
      bank_addr = wide[ADDR_W-1:0];
    end
  endfunction

  reg     [            LANE_W-1:0] lane_in           [0:RECORDS-1];
  reg     [    RECORDS*LANE_W-1:0] slice_in;
  wire    [    RECORDS*LANE_W-1:0] slice_lanes;
  wire    [           RECORDS-1:0] slice_mask;
  wire                             slice_valid;
  reg     [           RECORDS-1:0] lane_push;
  reg     [           RECORDS-1:0] lane_token;
  reg     [            BANK_W-1:0] lane_bank         [0:RECORDS-1];
  reg     [           PLACE_W-1:0] lane_place        [0:RECORDS-1];
  reg     [           ENTRY_W-1:0] lane_entry        [0:RECORDS-1];
  reg                              room;
  reg                              token_found;
  reg     [             ROW_W-1:0] token_found_row;
  reg                              token_pending;
  reg     [             ROW_W-1:0] token_pending_row;
  // The queue levels are read by the formal harness only
  // verilator lint_off UNUSEDSIGNAL
  wire    [         QUEUE_PTR_W:0] queue_count       [  0:BANKS-1];
  // verilator lint_on UNUSEDSIGNAL
  wire    [ BANKS*QUEUE_DEPTH-1:0] queue_space;
  reg     [   RECORDS*PLACE_W-1:0] push_place;
  reg     [BANK_W+QUEUE_PTR_W-1:0] space_index;
  wire    [             BANKS-1:0] queue_empty;
  reg     [           RECORDS-1:0] bank_push         [  0:BANKS-1];
  reg     [   RECORDS*ENTRY_W-1:0] push_data;
  integer                          record;
  integer                          other;

  // Build the queue entries and their places ahead of the slice
  always @(*) begin
    for (record = 0; record < RECORDS; record = record + 1) begin : lanes
      reg [RECORD_W-1:0] acc;
      reg [ROW_W-1:0] row;
      reg [PLACE_W-1:0] place;
      acc   = in_data[record*RECORD_W+:RECORD_W];
      row   = acc[AMV_CONTRIB_ROW_LSB+:ROW_W];
      place = {PLACE_W{1'b0}};
      for (other = 0; other < record; other = other + 1) begin
        if (!in_data[other*RECORD_W+AMV_CONTRIB_EOR_BIT] &&
            in_data[other*RECORD_W+:BANK_W] == acc[BANK_W-1:0]) begin
          place = place + 1'b1;
        end
      end
      lane_in[record] = {
        acc[AMV_CONTRIB_EOR_BIT],
        acc[BANK_W-1:0],
        place,
        acc[AMV_ACC_TAG_BIT],
        row,
        acc[AMV_CONTRIB_WEIGHT_LSB+:16],
        acc[AMV_CONTRIB_VALUE_LSB+:26],
        bank_addr(row, acc[COL_W-1:BANK_W])
      };
      slice_in[record*LANE_W+:LANE_W] = lane_in[record];
    end
  end

  amv_reg_slice #(
      .WIDTH(RECORDS + RECORDS * LANE_W)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_mask, slice_in}),
      .out_valid(slice_valid),
      .out_ready(take),
      .out_data ({slice_mask, slice_lanes})
  );

  // Unpack the group and check that every bank queue has room for its records
  always @(*) begin
    room = 1'b1;
    token_found = 1'b0;
    token_found_row = {ROW_W{1'b0}};
    for (record = 0; record < RECORDS; record = record + 1) begin
      lane_token[record] = slice_mask[record] & slice_lanes[record*LANE_W+LANE_W-1];
      lane_push[record] = slice_mask[record] & ~slice_lanes[record*LANE_W+LANE_W-1];
      lane_bank[record] = slice_lanes[record*LANE_W+PLACE_W+ENTRY_W+:BANK_W];
      lane_place[record] = slice_lanes[record*LANE_W+ENTRY_W+:PLACE_W];
      lane_entry[record] = slice_lanes[record*LANE_W+:ENTRY_W];
      space_index = {lane_bank[record], {QUEUE_PTR_W{1'b0}}} +
          {{(BANK_W + QUEUE_PTR_W - PLACE_W) {1'b0}}, lane_place[record]};
      if (lane_push[record] && !queue_space[space_index]) begin
        room = 1'b0;
      end
      if (lane_token[record]) begin
        token_found = 1'b1;
        token_found_row = lane_entry[record][ENTRY_ROW_LSB+:ROW_W];
      end
    end
  end

  // A unit is held behind its own token, and after its frame end until the next frame starts
  assign take = slice_valid & open & room & ~token_pending & ~frame_ended;
  assign take_mask = take ? lane_push : {RECORDS{1'b0}};

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < RECORDS; lane_index = lane_index + 1) begin : g_lane
      assign take_bank[lane_index*BANK_W+:BANK_W] = lane_bank[lane_index];
      assign take_entry[lane_index*ENTRY_W+:ENTRY_W] = lane_entry[lane_index];
    end
  endgenerate

  // Steer the records to their bank queues
  always @(*) begin
    for (other = 0; other < BANKS; other = other + 1) begin
      for (record = 0; record < RECORDS; record = record + 1) begin
        bank_push[other][record] = take_mask[record] && lane_bank[record] == other[BANK_W-1:0];
      end
    end
    for (record = 0; record < RECORDS; record = record + 1) begin
      push_data[record*ENTRY_W+:ENTRY_W]  = lane_entry[record];
      push_place[record*PLACE_W+:PLACE_W] = lane_place[record];
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_queue
      amv_window_queue #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (QUEUE_DEPTH),
          .PTR_W  (QUEUE_PTR_W),
          .RECORDS(RECORDS),
          .PLACE_W(PLACE_W)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (bank_push[bank_index]),
          .push_data (push_data),
          .push_place(push_place),
          .pop       (pop[bank_index]),
          .count     (queue_count[bank_index]),
          .space     (queue_space[bank_index*QUEUE_DEPTH+:QUEUE_DEPTH]),
          .empty     (queue_empty[bank_index]),
          .head      (head_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  assign head_valid = ~queue_empty;

  // Apply a token once every record ahead of it has left the queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_pending <= 1'b0;
      token_pending_row <= {ROW_W{1'b0}};
      token_apply <= 1'b0;
      token_row <= {ROW_W{1'b0}};
      frame_ended <= 1'b0;
      expected_tag <= 1'b0;
    end else begin
      token_apply <= 1'b0;
      if (take && token_found) begin
        token_pending <= 1'b1;
        token_pending_row <= token_found_row;
      end else if (token_pending && (&queue_empty)) begin
        token_pending <= 1'b0;
        token_apply <= 1'b1;
        token_row <= token_pending_row;
        if (token_pending_row == FRAME_END_ROW) begin
          frame_ended  <= 1'b1;
          expected_tag <= ~expected_tag;
        end
      end
      if (frame_start) begin
        frame_ended <= 1'b0;
        token_row   <= {ROW_W{1'b0}};
      end
    end
  end

endmodule
