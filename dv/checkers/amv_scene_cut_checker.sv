// Scene-cut checker
module amv_scene_cut_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] cfg_grid_cols,
    input logic [ 6:0] cfg_grid_rows,
    input logic        thumb_valid,
    input logic        thumb_ready,
    input logic [22:0] thumb_data,
    input logic        thumb_end,
    input logic        cut_abort,
    input logic        cut_done,
    input logic        cut_flag
);

  logic [7:0] column;
  logic [6:0] row;
  logic [14:0] position;
  logic [14:0] last_position;
  logic started;

  assign column   = thumb_data[15:8];
  assign row      = thumb_data[22:16];
  assign position = {row, column};

  // Remember the last vertex of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      last_position <= '0;
    end else if (cut_abort) begin
      started <= 1'b0;
    end else if (thumb_valid && thumb_ready) begin
      started <= !thumb_end;
      last_position <= position;
    end else if (thumb_end) begin
      started <= 1'b0;
    end
  end

  amv_valid_ready_checker #(
      .WIDTH(23)
  ) u_thumb (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(thumb_valid),
      .ready(thumb_ready),
      .data (thumb_data)
  );

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !thumb_ready)
  else $error("%m: sample taken during reset");

  // Samples lie on the grid and come in row-major order
  a_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      thumb_valid |-> column < cfg_grid_cols && row < cfg_grid_rows && column < 8'd192 && row < 7'd108)
  else $error("%m: sample of vertex (%0d, %0d) outside the grid", column, row);

  a_row_major :
  assert property (@(posedge clk) disable iff (!rst_n)
      thumb_valid && thumb_ready && started |-> position > last_position)
  else $error("%m: vertex (%0d, %0d) out of order", column, row);

  // One answer for every end that no abort meets, nine cycles later
  a_done_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      thumb_end && !cut_abort ##1 !cut_abort [* 8] |=> cut_done)
  else $error("%m: no answer to the end of a thumbnail");

  // An aborted frame gets no answer
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cut_abort |=> !cut_done)
  else $error("%m: answer to an aborted frame");

  a_done_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) cut_done |-> $past(thumb_end, 9))
  else $error("%m: answer without an end");

  a_flag_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) cut_flag |-> cut_done)
  else $error("%m: cut flag outside the done pulse");

  // Scene cut found
  c_scene_cut : cover property (@(posedge clk) disable iff (!rst_n) cut_done && cut_flag);

endmodule
