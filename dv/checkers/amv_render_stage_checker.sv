// Render stage checker
module amv_render_stage_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         rs_start,
    input logic         rs_busy,
    input logic         rs_done,
    input logic         rs_sums_load,
    input logic [ 47:0] rs_sum_emitted,
    input logic [ 47:0] rs_sum_retired,
    input logic [ 47:0] rs_sum_late,
    input logic [ 47:0] rs_sum_early,
    input logic [ 47:0] rs_sum_discard,
    input logic [ 47:0] win_sum_in,
    input logic         wf_arvalid,
    input logic         tex_arvalid,
    input logic         fw_awvalid,
    input logic         fw_wvalid,
    input logic         tex_flush,
    input logic         tex_valid,
    input logic         tex_ready,
    input logic [ 31:0] tex_data,
    input logic         retired_valid,
    input logic         retired_ready,
    input logic [175:0] retired_data,
    input logic         pixel_valid,
    input logic         pixel_ready,
    input logic [ 33:0] pixel_record,
    input logic [  3:0] merged_valid,
    input logic [  3:0] merged_ready,
    input logic [ 15:0] merged_mask,
    input logic [1119:0] merged_data,
    input logic         frame_go,
    input logic         stream_sof,
    input logic         win_grant
);

  // Every splat weight is accounted for once at the frame end
  a_weight_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_sums_load |-> rs_sum_emitted == rs_sum_retired + rs_sum_late + rs_sum_early + rs_sum_discard)
  else
    $error(
        "%m: emitted %0d, retired %0d, late %0d, early %0d, discarded %0d",
        rs_sum_emitted,
        rs_sum_retired,
        rs_sum_late,
        rs_sum_early,
        rs_sum_discard
    );

  a_window_takes_all :
  assert property (@(posedge clk) disable iff (!rst_n) rs_sums_load |-> win_sum_in == rs_sum_emitted)
  else $error("%m: window took %0d of %0d emitted", win_sum_in, rs_sum_emitted);

  // Stage handshake
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rs_done |-> $past(rs_busy))
  else $error("%m: done without a running frame");

  a_sums_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) rs_sums_load == rs_done)
  else $error("%m: sums loaded apart from the done pulse");

  a_start_leaves_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rs_start && !rs_busy |=> rs_busy)
  else $error("%m: start not taken while idle");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) rs_done |=> !rs_busy && !rs_done)
  else $error("%m: busy or done after the done pulse");

  // Count frame starts against stream starts of frame, which may come first after an early end
  logic [7:0] frames_started;
  logic [7:0] frames_arrived;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started <= '0;
      frames_arrived <= '0;
    end else begin
      if (frame_go) frames_started <= frames_started + 8'd1;
      if (stream_sof) frames_arrived <= frames_arrived + 8'd1;
    end
  end

  a_grant_after_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_grant |-> $signed(frames_arrived - frames_started) >= 0)
  else $error("%m: row grant passed before the start of frame of the running frame");

  // No AXI request from the second edge of a reset on
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !wf_arvalid && !tex_arvalid && !fw_awvalid && !fw_wvalid)
  else $error("%m: AXI request during reset");

  // Streams between the units; the texture stream is abandoned when an input frame ends early
  amv_valid_ready_checker #(
      .WIDTH(32)
  ) u_texture (
      .clk  (clk),
      .rst_n(rst_n && !tex_flush),
      .valid(tex_valid),
      .ready(tex_ready),
      .data (tex_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(176)
  ) u_retired (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(retired_valid),
      .ready(retired_ready),
      .data (retired_data)
  );

  amv_valid_ready_checker #(
      .WIDTH(34)
  ) u_pixel (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pixel_valid),
      .ready(pixel_ready),
      .data (pixel_record)
  );

  for (genvar unit = 0; unit < 4; unit++) begin : g_merged
    amv_valid_ready_checker #(
        .WIDTH(4 + 280)
    ) u_merged (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(merged_valid[unit]),
        .ready(merged_ready[unit]),
        .data ({merged_mask[4*unit+:4], merged_data[280*unit+:280]})
    );
  end

endmodule
