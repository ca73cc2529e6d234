// Scaler checker
module amv_scaler_checker #(
    parameter int UP_W = 54,
    parameter int APIX_W = 35,
    parameter int THUMB_W = 23
) (
    input logic               clk,
    input logic               rst_n,
    input logic               small_image,
    input logic               in_valid,
    input logic               in_ready,
    input logic [   UP_W-1:0] in_data,
    input logic               pix_valid,
    input logic               pix_ready,
    input logic [ APIX_W-1:0] pix_data,
    input logic               thumb_valid,
    input logic               thumb_ready,
    input logic [THUMB_W-1:0] thumb_data,
    input logic               done,
    input logic               thumb_empty,
    // Input counters of the horizontal pass
    input logic               frame_end,
    input logic               row_end,
    input logic [       10:0] cur_x,
    input logic               row_view,
    input logic               next_view,
    input logic [       10:0] next_row,
    // Column engine
    input logic               emit_ready,
    input logic [       10:0] head_need,
    // Ring writes against the oldest row still read
    input logic               ring_wr_en,
    input logic               ring_wr_view,
    input logic [       11:0] rows_left,
    input logic [       11:0] rows_right,
    input logic [        1:0] gate_free,
    input logic [       11:0] gate_limit_left,
    input logic [       11:0] gate_limit_right,
    // Output buffer pushes
    input logic               pix_push,
    input logic               pix_push_ready,
    input logic               thumb_push,
    input logic               thumb_push_ready
);

  logic [8:0] out_col;
  logic out_view;
  logic [8:0] out_line;
  logic [14:0] last_vertex;
  logic vertex_seen;
  logic take;
  logic pix_take;
  logic thumb_take;
  logic [8:0] last_col;
  logic [8:0] last_line;
  logic [10:0] row_y;
  logic [11:0] ring_wr_row;

  assign take = in_valid && in_ready;
  assign pix_take = pix_valid && pix_ready;
  assign thumb_take = thumb_valid && thumb_ready;
  assign last_col = small_image ? 9'd255 : 9'd511;
  assign last_line = small_image ? 9'd143 : 9'd287;

  // Rows go in order, so the row being written is the count of complete rows
  assign row_y = next_view ? next_row : next_row - 11'd1;
  assign ring_wr_row = ring_wr_view ? rows_right : rows_left;

  // Hold every stream until taken
  amv_valid_ready_checker #(
      .WIDTH(UP_W)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(APIX_W)
  ) u_pix (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pix_valid),
      .ready(pix_ready),
      .data (pix_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(THUMB_W)
  ) u_thumb (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(thumb_valid),
      .ready(thumb_ready),
      .data (thumb_data)
  );

  // Nothing taken or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !pix_valid && !thumb_valid && !done)
  else $error("%m: handshake or done during reset");

  // Pixels arrive in frame stream order
  a_in_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> in_data[53] == (row_end && frame_end))
  else $error("%m: start of frame where the count does not expect it");

  a_in_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> in_data[40:30] == (row_end ? 11'd0 : cur_x + 11'd1))
  else $error("%m: pixel x %0d out of order", in_data[40:30]);

  a_in_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !frame_end |-> in_data[52] == (row_end ? next_view : row_view))
  else $error("%m: pixel view out of order");

  a_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) take && !row_end |-> in_data[51:41] == row_y)
  else $error("%m: pixel row out of order");

  // The engine never passes the pixel that a pending column needs
  a_column_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) emit_ready |-> cur_x <= head_need)
  else $error("%m: column needs pixel %0d, engine at %0d", head_need, cur_x);

  // A ring row is never written while a pending line still reads its slot
  a_ring_write_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_wr_en |-> (ring_wr_view ? (gate_free[1] || ring_wr_row <= gate_limit_right)
                                   : (gate_free[0] || ring_wr_row <= gate_limit_left)))
  else
    $error("%m: ring row %0d of view %0d overwrites a row still needed", ring_wr_row, ring_wr_view);

  // The credits keep both output buffers from refusing a record
  a_pix_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pix_push |-> pix_push_ready)
  else $error("%m: analysis pixel pushed into a full buffer");

  a_thumb_credit :
  assert property (@(posedge clk) disable iff (!rst_n) thumb_push |-> thumb_push_ready)
  else $error("%m: thumbnail record pushed into a full buffer");

  // Analysis stream order: left line b, right line b, with start of frame and end of line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_col  <= 9'd0;
      out_view <= 1'b0;
      out_line <= 9'd0;
    end else if (pix_take) begin
      if (out_col == last_col) begin
        out_col  <= 9'd0;
        out_view <= ~out_view;
        if (out_view) begin
          out_line <= (out_line == last_line) ? 9'd0 : out_line + 9'd1;
        end
      end else begin
        out_col <= out_col + 9'd1;
      end
    end
  end

  a_pix_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid |-> pix_data[34] == out_view && pix_data[33] == (out_col == last_col) &&
                    pix_data[32] == (out_line == 9'd0 && out_col == 9'd0))
  else
    $error(
        "%m: analysis pixel flags out of order at line %0d column %0d view %0d",
        out_line,
        out_col,
        out_view
    );

  // Done follows the later of the two streams' last transfers by two cycles
  a_done_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !pix_valid && thumb_empty)
  else $error("%m: done pulse with records of the frame still waiting");

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_take && out_view && out_col == last_col && out_line == last_line && thumb_empty |=>
      ##1 done)
  else $error("%m: no done pulse two cycles after the frame's last pixel");

  a_done_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> out_line == 9'd0 && out_col == 9'd0 && !out_view)
  else $error("%m: done pulse inside a frame");

  // Thumbnail samples in row-major order, starting again at vertex (0, 0)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_seen <= 1'b0;
      last_vertex <= 15'd0;
    end else if (thumb_take) begin
      vertex_seen <= 1'b1;
      last_vertex <= thumb_data[22:8];
    end
  end

  a_thumb_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      thumb_valid && vertex_seen |-> thumb_data[22:8] > last_vertex || thumb_data[22:8] == 15'd0)
  else
    $error(
        "%m: vertex (%0d, %0d) after (%0d, %0d)",
        thumb_data[15:8],
        thumb_data[22:16],
        last_vertex[7:0],
        last_vertex[14:8]
    );

  c_pix_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pix_valid && !pix_ready);

  c_input_held :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule
