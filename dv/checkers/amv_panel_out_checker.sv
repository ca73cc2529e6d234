// Panel output checker
module amv_panel_out_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        panel_clk,
    input logic        panel_rst_n,
    input logic [11:0] cfg_panel_h,
    input logic        frame_start,
    input logic        grant,
    input logic        row_open,
    input logic [11:0] rows_granted,
    input logic        in_valid,
    input logic        in_ready,
    input logic [33:0] in_record,
    input logic        discard,
    input logic        drop,
    input logic        fifo_wr_valid,
    input logic        discard_inc,
    input logic [ 4:0] underrun_pending,
    input logic        vout_tvalid,
    input logic        vout_tready,
    input logic [33:0] vout_record
);

  // Grants: one row open at a time, never past the panel height
  a_grant_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> row_open)
  else $error("%m: grant without its row opened");

  a_grant_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> rows_granted <= cfg_panel_h)
  else $error("%m: more rows granted than the panel has");

  a_no_grant_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !grant)
  else $error("%m: grant in the frame start cycle");

  // Nothing reaches the FIFO while dropping, and a discard follows a dropped pixel
  a_drop_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !fifo_wr_valid)
  else $error("%m: dropped pixel offered to the FIFO");

  a_discard_counted :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && drop |=> discard_inc)
  else $error("%m: dropped pixel not counted");

  a_drop_only_in_discard :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> discard)
  else $error("%m: pixel dropped outside discard");

  // Closed in reset
  a_in_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("%m: pixel input ready during the core reset");

  a_vout_idle_in_reset :
  assert property (@(posedge panel_clk) !panel_rst_n |-> !vout_tvalid)
  else $error("%m: vout_tvalid during the panel reset");

  // Underrun backlog stays small because the panel clock is slower
  a_underrun_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) underrun_pending < 5'd8)
  else $error("%m: underrun backlog %0d", underrun_pending);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) discard_inc);

  c_resume :
  cover property (@(posedge clk) disable iff (!rst_n) discard && in_valid && in_ready && !drop);

  // Handshakes on both streams
  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_record)
  );

  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_vout (
      .clk  (panel_clk),
      .rst_n(panel_rst_n),
      .valid(vout_tvalid),
      .ready(vout_tready),
      .data (vout_record)
  );

endmodule
