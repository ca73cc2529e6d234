// Assembly feeder checker
module amv_asm_feeder_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         flushing,
    input logic         feed_done,
    input logic         feed_abort_ack,
    input logic         bin_idle,
    input logic         warp_idle,
    input logic [  1:0] cfg_valid,
    input logic [  1:0] cfg_ready,
    input logic [ 63:0] cfg_data,
    input logic [  1:0] data_valid,
    input logic [  1:0] data_ready,
    input logic [ 69:0] data_data,
    input logic         bin_arvalid,
    input logic         bin_arready,
    input logic [ 39:0] bin_araddr,
    input logic [  7:0] bin_arlen,
    input logic         warp_arvalid,
    input logic         warp_arready,
    input logic [ 39:0] warp_araddr,
    input logic [  7:0] warp_arlen,
    input logic [  1:0] asm_start,
    input logic [  1:0] core_running,
    input logic [  4:0] cfg_used_0,
    input logic [  4:0] cfg_used_1,
    input logic [  5:0] data_used_0,
    input logic [  5:0] data_used_1
);

  localparam int CFG_DEPTH = 16;
  localparam int DATA_DEPTH = 32;
  localparam int PAGE_BEATS = 128;
  localparam logic [2:0] END_TAG = 3'd4;

  // Words toward the cores hold until taken, except while an abort drains them
  for (genvar core = 0; core < 2; core++) begin : g_core
    a_cfg_hold : assert property (@(posedge clk) disable iff (!rst_n || flushing)
        cfg_valid[core] && !cfg_ready[core] |=> cfg_valid[core] &&
        $stable(cfg_data[core*32+:32]))
    else $error("%m: configuration word dropped before ready");

    a_data_hold : assert property (@(posedge clk) disable iff (!rst_n || flushing)
        data_valid[core] && !data_ready[core] |=> data_valid[core] &&
        $stable(data_data[core*35+:35]))
    else $error("%m: data word dropped before ready");

    a_tag_range : assert property (@(posedge clk) disable iff (!rst_n)
        data_valid[core] |-> data_data[core*35+32+:3] <= END_TAG)
    else $error("%m: data tag out of range");

    a_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
        asm_start[core] |-> $past(!core_running[core]))
    else $error("%m: core started while it runs");

    a_quiet : assert property (@(posedge clk) flushing |-> !cfg_valid[core] && !data_valid[core])
    else $error("%m: word offered while an abort drains");
  end

  // Read requests hold, and stay inside a 4 KB page
  a_bin_hold : assert property (@(posedge clk) disable iff (!rst_n)
      bin_arvalid && !bin_arready |=> bin_arvalid && $stable(bin_araddr) && $stable(bin_arlen))
  else $error("%m: bin request changed before it was taken");

  a_warp_hold : assert property (@(posedge clk) disable iff (!rst_n)
      warp_arvalid && !warp_arready |=> warp_arvalid && $stable(warp_araddr) && $stable(warp_arlen))
  else $error("%m: warp request changed before it was taken");

  a_bin_legal : assert property (@(posedge clk) disable iff (!rst_n)
      bin_arvalid |-> bin_araddr[4:0] == 5'd0 && bin_arlen < 8'd16 &&
      int'(bin_araddr[11:5]) + int'(bin_arlen) < PAGE_BEATS)
  else $error("%m: illegal bin burst");

  a_warp_legal : assert property (@(posedge clk) disable iff (!rst_n)
      warp_arvalid |-> warp_araddr[4:0] == 5'd0 && warp_arlen < 8'd16 &&
      int'(warp_araddr[11:5]) + int'(warp_arlen) < PAGE_BEATS)
  else $error("%m: illegal warp burst");

  // Queue reservations never exceed the queues
  a_room : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_used_0 <= CFG_DEPTH && cfg_used_1 <= CFG_DEPTH &&
      data_used_0 <= DATA_DEPTH && data_used_1 <= DATA_DEPTH)
  else $error("%m: output queue overbooked");

  // An abort ends with nothing outstanding on AXI
  a_abort_drained : assert property (@(posedge clk) disable iff (!rst_n)
      feed_abort_ack |-> bin_idle && warp_idle)
  else $error("%m: abort acknowledged with reads outstanding");

  a_one_end : assert property (@(posedge clk) disable iff (!rst_n)
      !(feed_done && feed_abort_ack))
  else $error("%m: done and abort acknowledged together");

  // No request while in reset
  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |-> !bin_arvalid && !warp_arvalid && cfg_valid == 2'b00 && data_valid == 2'b00)
  else $error("%m: transfer offered in reset");

endmodule
