// Frame scheduler miter for M04
module amv_frame_sched_miter (
    clk,
    rst_n,
    ctrl_enable,
    ctrl_stop,
    axi_idle,
    desc_valid,
    desc_data,
    vin_sof,
    vin_sof_wait,
    vin_frame_abort,
    frame_set,
    ana_done,
    ana_truncated,
    ana_scene_cut,
    solve_done,
    solve_failed,
    solve_aborted,
    render_done
);

  `include "amv_regs.vh"
  `include "amv_sizes.vh"

  input wire clk;
  input wire rst_n;
  input wire ctrl_enable;
  input wire ctrl_stop;
  input wire axi_idle;
  input wire desc_valid;
  input wire [AMV_DESC_REC_W-1:0] desc_data;
  input wire vin_sof;
  input wire vin_sof_wait;
  input wire vin_frame_abort;
  input wire [AMV_SET_W-1:0] frame_set;
  input wire ana_done;
  input wire ana_truncated;
  input wire ana_scene_cut;
  input wire solve_done;
  input wire solve_failed;
  input wire solve_aborted;
  input wire render_done;

  wire gold_desc_pop;
  wire gold_vin_frame_allow;
  wire gold_vin_frame_keep;
  wire mutant_vin_frame_allow;
  wire mutant_vin_frame_keep;
  wire gold_slot_start;
  wire gold_ana_start;
  wire [AMV_SET_W-1:0] gold_ana_set;
  wire [AMV_FRAME_W-1:0] gold_ana_frame;
  wire [1:0] gold_bin_set_busy;
  wire gold_bin_start_allowed;
  wire gold_solve_start;
  wire [AMV_SET_W-1:0] gold_solve_set;
  wire [AMV_FRAME_W-1:0] gold_solve_frame;
  wire [AMV_WARP_SLOT_W-1:0] gold_solve_warp_slot;
  wire [AMV_WARP_SLOT_W-1:0] gold_solve_prev_slot;
  wire gold_solve_prev_valid;
  wire gold_solve_busy;
  wire gold_solve_next_ready;
  wire gold_render_start;
  wire [AMV_SET_W-1:0] gold_render_set;
  wire [AMV_FRAME_W-1:0] gold_render_frame;
  wire [AMV_WARP_SLOT_W-1:0] gold_render_warp_slot;
  wire gold_render_warp_valid;
  wire gold_sched_idle;
  wire gold_sched_busy;
  wire gold_warp_valid;
  wire [AMV_IRQ_W-1:0] gold_sched_event;
  wire [AMV_CFG_CODE_W-1:0] gold_config_error_code;
  wire gold_cnt_frames_in_inc;
  wire gold_cnt_frames_out_inc;
  wire mutant_desc_pop;
  wire mutant_slot_start;
  wire mutant_ana_start;
  wire [AMV_SET_W-1:0] mutant_ana_set;
  wire [AMV_FRAME_W-1:0] mutant_ana_frame;
  wire [1:0] mutant_bin_set_busy;
  wire mutant_bin_start_allowed;
  wire mutant_solve_start;
  wire [AMV_SET_W-1:0] mutant_solve_set;
  wire [AMV_FRAME_W-1:0] mutant_solve_frame;
  wire [AMV_WARP_SLOT_W-1:0] mutant_solve_warp_slot;
  wire [AMV_WARP_SLOT_W-1:0] mutant_solve_prev_slot;
  wire mutant_solve_prev_valid;
  wire mutant_solve_busy;
  wire mutant_solve_next_ready;
  wire mutant_render_start;
  wire [AMV_SET_W-1:0] mutant_render_set;
  wire [AMV_FRAME_W-1:0] mutant_render_frame;
  wire [AMV_WARP_SLOT_W-1:0] mutant_render_warp_slot;
  wire mutant_render_warp_valid;
  wire mutant_sched_idle;
  wire mutant_sched_busy;
  wire mutant_warp_valid;
  wire [AMV_IRQ_W-1:0] mutant_sched_event;
  wire [AMV_CFG_CODE_W-1:0] mutant_config_error_code;
  wire mutant_cnt_frames_in_inc;
  wire mutant_cnt_frames_out_inc;
  reg reset_seen;
  reg render_active;

  // Hold reset in the first cycle
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Track the render stage from its start pulse to its done pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      render_active <= 1'b0;
    end else if (gold_render_start) begin
      render_active <= 1'b1;
    end else if (render_done) begin
      render_active <= 1'b0;
    end
  end

  // Original and mutant on the same inputs
  amv_frame_sched u_gold (
      .*,
      .desc_pop(gold_desc_pop),
      .vin_frame_allow(gold_vin_frame_allow),
      .vin_frame_keep(gold_vin_frame_keep),
      .slot_start(gold_slot_start),
      .ana_start(gold_ana_start),
      .ana_set(gold_ana_set),
      .ana_frame(gold_ana_frame),
      .bin_set_busy(gold_bin_set_busy),
      .bin_start_allowed(gold_bin_start_allowed),
      .solve_start(gold_solve_start),
      .solve_set(gold_solve_set),
      .solve_frame(gold_solve_frame),
      .solve_warp_slot(gold_solve_warp_slot),
      .solve_prev_slot(gold_solve_prev_slot),
      .solve_prev_valid(gold_solve_prev_valid),
      .solve_busy(gold_solve_busy),
      .solve_next_ready(gold_solve_next_ready),
      .render_start(gold_render_start),
      .render_set(gold_render_set),
      .render_frame(gold_render_frame),
      .render_warp_slot(gold_render_warp_slot),
      .render_warp_valid(gold_render_warp_valid),
      .sched_idle(gold_sched_idle),
      .sched_busy(gold_sched_busy),
      .warp_valid(gold_warp_valid),
      .sched_event(gold_sched_event),
      .config_error_code(gold_config_error_code),
      .cnt_frames_in_inc(gold_cnt_frames_in_inc),
      .cnt_frames_out_inc(gold_cnt_frames_out_inc)
  );

  amv_frame_sched_mutant u_mutant (
      .*,
      .desc_pop(mutant_desc_pop),
      .vin_frame_allow(mutant_vin_frame_allow),
      .vin_frame_keep(mutant_vin_frame_keep),
      .slot_start(mutant_slot_start),
      .ana_start(mutant_ana_start),
      .ana_set(mutant_ana_set),
      .ana_frame(mutant_ana_frame),
      .bin_set_busy(mutant_bin_set_busy),
      .bin_start_allowed(mutant_bin_start_allowed),
      .solve_start(mutant_solve_start),
      .solve_set(mutant_solve_set),
      .solve_frame(mutant_solve_frame),
      .solve_warp_slot(mutant_solve_warp_slot),
      .solve_prev_slot(mutant_solve_prev_slot),
      .solve_prev_valid(mutant_solve_prev_valid),
      .solve_busy(mutant_solve_busy),
      .solve_next_ready(mutant_solve_next_ready),
      .render_start(mutant_render_start),
      .render_set(mutant_render_set),
      .render_frame(mutant_render_frame),
      .render_warp_slot(mutant_render_warp_slot),
      .render_warp_valid(mutant_render_warp_valid),
      .sched_idle(mutant_sched_idle),
      .sched_busy(mutant_sched_busy),
      .warp_valid(mutant_warp_valid),
      .sched_event(mutant_sched_event),
      .config_error_code(mutant_config_error_code),
      .cnt_frames_in_inc(mutant_cnt_frames_in_inc),
      .cnt_frames_out_inc(mutant_cnt_frames_out_inc)
  );

  // Compare the outputs
  assert property (@(posedge clk) gold_desc_pop == mutant_desc_pop);
  assert property (@(posedge clk) gold_vin_frame_allow == mutant_vin_frame_allow);
  assert property (@(posedge clk) gold_vin_frame_keep == mutant_vin_frame_keep);
  assert property (@(posedge clk) gold_slot_start == mutant_slot_start);
  assert property (@(posedge clk) gold_ana_start == mutant_ana_start);
  assert property (@(posedge clk) gold_ana_set == mutant_ana_set);
  assert property (@(posedge clk) gold_ana_frame == mutant_ana_frame);
  assert property (@(posedge clk) gold_bin_set_busy == mutant_bin_set_busy);
  assert property (@(posedge clk) gold_bin_start_allowed == mutant_bin_start_allowed);
  assert property (@(posedge clk) gold_solve_start == mutant_solve_start);
  assert property (@(posedge clk) gold_solve_set == mutant_solve_set);
  assert property (@(posedge clk) gold_solve_frame == mutant_solve_frame);
  assert property (@(posedge clk) gold_solve_warp_slot == mutant_solve_warp_slot);
  assert property (@(posedge clk) gold_solve_prev_slot == mutant_solve_prev_slot);
  assert property (@(posedge clk) gold_solve_prev_valid == mutant_solve_prev_valid);
  assert property (@(posedge clk) gold_solve_busy == mutant_solve_busy);
  assert property (@(posedge clk) gold_solve_next_ready == mutant_solve_next_ready);
  assert property (@(posedge clk) gold_render_start == mutant_render_start);
  assert property (@(posedge clk) gold_render_set == mutant_render_set);
  assert property (@(posedge clk) gold_render_warp_slot == mutant_render_warp_slot);
  assert property (@(posedge clk) gold_render_warp_valid == mutant_render_warp_valid);
  assert property (@(posedge clk) gold_sched_idle == mutant_sched_idle);
  assert property (@(posedge clk) gold_sched_busy == mutant_sched_busy);
  assert property (@(posedge clk) gold_warp_valid == mutant_warp_valid);
  assert property (@(posedge clk) gold_sched_event == mutant_sched_event);
  assert property (@(posedge clk) gold_config_error_code == mutant_config_error_code);
  assert property (@(posedge clk) gold_cnt_frames_in_inc == mutant_cnt_frames_in_inc);
  assert property (@(posedge clk) gold_cnt_frames_out_inc == mutant_cnt_frames_out_inc);

  // The render stage reads its frame record from the start pulse to the done pulse
  assert property (@(posedge clk) !(gold_render_start || render_active)
                                  || gold_render_frame == mutant_render_frame);

endmodule
