// Warp interpolation checker
module amv_warp_interp_checker #(
    parameter int FIFO_DEPTH = 32,
    parameter int CREDIT_W = 6,
    parameter int VALID_DEPTH = 23,
    parameter int VIEWS = 9
) (
    input logic                clk,
    input logic                rst_n,
    input logic                wi_start,
    input logic                wi_done,
    input logic [        11:0] wi_retire_row,
    input logic                tex_valid,
    input logic                tex_ready,
    input logic [        31:0] tex_data,
    input logic [         3:0] splat_valid,
    input logic [         3:0] splat_ready,
    input logic [       559:0] splat_data,
    input logic [         2:0] state,
    input logic                warp_valid,
    input logic [         6:0] cell_row,
    input logic                wf_band_ready,
    input logic [         6:0] wf_band_row,
    input logic [        11:0] row_nominal,
    input logic [         5:0] cfg_margin,
    input logic [        10:0] cfg_width,
    input logic [        10:0] cfg_height,
    input logic [         7:0] cfg_grid_w,
    input logic [         6:0] cfg_grid_h,
    input logic [        63:0] cfg_steps,
    input logic [         7:0] grid_col_last,
    input logic [         6:0] grid_row_last,
    input logic [        10:0] view_col_last,
    input logic [        10:0] view_row_last,
    input logic [        63:0] walk_steps,
    input logic [         3:0] issue_mask,
    input logic [         3:0] fifo_in_ready,
    input logic [         3:0] push,
    input logic [CREDIT_W-1:0] credit       [4],
    input logic [         3:0] cfg_views,
    input logic [        15:0] cfg_baseline,
    input logic [        15:0] view_k       [VIEWS]
);

  localparam int UNITS = 4;
  localparam int SPLAT_W = 140;
  localparam int EOR_BIT = 138;
  localparam int ROW_LSB = 26;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_ROW_WAIT = 3'd3;
  localparam logic [2:0] ST_PIXELS = 3'd4;
  localparam logic [2:0] ST_DRAIN = 3'd6;

  logic [11:0] last_token[UNITS];
  logic [UNITS-1:0] frame_ended;

  // Handshakes on every output and on the texture input
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    amv_valid_ready_checker #(
        .WIDTH(SPLAT_W)
    ) u_splat (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(splat_valid[unit]),
        .ready(splat_ready[unit]),
        .data (splat_data[unit*SPLAT_W+:SPLAT_W])
    );

    // Keep a FIFO from overflowing and its credits in range
    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) push[unit] |-> fifo_in_ready[unit])
    else $error("%m: unit %0d FIFO pushed while full", unit);

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit[unit] <= FIFO_DEPTH)
    else $error("%m: unit %0d credit above the FIFO depth", unit);

    a_credit_spent :
    assert property (@(posedge clk) disable iff (!rst_n) issue_mask[unit] |-> credit[unit] != 0)
    else $error("%m: unit %0d issued without a credit", unit);
  end

  // Take texture only while issuing pixels
  a_texture_state :
  assert property (@(posedge clk) disable iff (!rst_n) tex_ready |-> state == ST_PIXELS)
  else $error("%m: texture taken outside a row");

  a_texture_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tex_ready |-> tex_valid)
  else $error("%m: texture ready without valid");

  // Start a row only with its band and inside the window
  a_row_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_ROW_WAIT && warp_valid ##1 state == ST_PIXELS |->
      $past(
      wf_band_ready
  ) && $past(
      wf_band_row
  ) == $past(
      cell_row
  ))
  else $error("%m: row started without its band");

  a_row_throttle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_ROW_WAIT ##1 state == ST_PIXELS |->
      13'($past(
      row_nominal
  )) + 13'($past(
      cfg_margin
  )) < 13'($past(
      wi_retire_row
  )) + 13'd48)
  else $error("%m: row started beyond the window");

  // Read the registered frame terms only while they match the set
  a_terms_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != ST_IDLE |-> grid_col_last == cfg_grid_w - 8'd2 && grid_row_last == cfg_grid_h - 7'd2
      && view_col_last == cfg_width - 11'd1 && view_row_last == cfg_height - 11'd1
      && walk_steps == cfg_steps)
  else $error("%m: registered frame terms behind the set");

  // Finish only with every job taken
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) wi_done |-> $past(
      state
  ) == ST_DRAIN && credit[0] == FIFO_DEPTH && credit[1] == FIFO_DEPTH && credit[2] == FIFO_DEPTH &&
      credit[3] == FIFO_DEPTH)
  else $error("%m: done with jobs still queued");

  // Tokens rise within a frame and 4095 is the last record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ended <= '0;
      for (int unit = 0; unit < UNITS; unit++) last_token[unit] <= '0;
    end else if (wi_start && state == ST_IDLE) begin
      frame_ended <= '0;
      for (int unit = 0; unit < UNITS; unit++) last_token[unit] <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (splat_valid[unit] && splat_ready[unit]) begin
          logic [SPLAT_W-1:0] record;
          record = splat_data[unit*SPLAT_W+:SPLAT_W];
          a_after_end :
          assert (!frame_ended[unit])
          else $error("%m: unit %0d job after its last token", unit);
          if (record[EOR_BIT]) begin
            a_token_order :
            assert (record[ROW_LSB+:12] >= last_token[unit])
            else
              $error(
                  "%m: unit %0d token row %0d after %0d",
                  unit,
                  record[ROW_LSB+:12],
                  last_token[unit]
              );
            last_token[unit] <= record[ROW_LSB+:12];
            if (record[ROW_LSB+:12] == 12'd4095) frame_ended[unit] <= 1'b1;
          end
        end
      end
    end
  end

  // Find a view beyond either camera, whose factor lies outside 0 to twice the baseline scale
  localparam logic [2:0] ST_SETUP = 3'd1;

  logic extrapolated;

  always_comb begin
    extrapolated = 1'b0;
    for (int view = 0; view < VIEWS; view++) begin
      if (view < cfg_views && ($signed(view_k[view]) < 0
                               || $signed(view_k[view]) > $signed({1'b0, cfg_baseline, 1'b0}))) begin
        extrapolated = 1'b1;
      end
    end
  end

  // Frame set up with an extrapolated view
  c_extrapolated : cover property (@(posedge clk) disable iff (!rst_n)
      state != ST_SETUP && $past(state == ST_SETUP) && extrapolated);

endmodule
