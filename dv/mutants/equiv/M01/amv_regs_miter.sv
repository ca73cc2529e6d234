// Register file miter for M01
module amv_regs_miter (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    slot_start,
    desc_pop,
    sched_idle,
    sched_busy,
    sched_warp_valid,
    irq_event,
    axi_err_client,
    axi_err_write,
    axi_err_resp,
    axi_illegal_info,
    config_error_code,
    cnt_frames_in_inc,
    cnt_frames_out_inc,
    cnt_truncated_inc,
    cnt_deadline_inc,
    cnt_solve_fail_inc,
    cnt_scene_cut_inc,
    cnt_out_discard_inc,
    cnt_underrun_inc,
    cnt_out_wait_inc,
    cnt_late_inc,
    cnt_early_inc,
    cnt_matches_load,
    cnt_matches_value,
    cnt_solve_cycles_load,
    cnt_solve_cycles_value,
    sums_load,
    sum_emitted,
    sum_retired,
    sum_late,
    sum_early,
    sum_discard
);

  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [AMV_APB_ADDR_W-1:0] apb_paddr;
  input wire [AMV_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  input wire slot_start;
  input wire desc_pop;
  input wire sched_idle;
  input wire sched_busy;
  input wire sched_warp_valid;
  input wire [AMV_IRQ_W-1:0] irq_event;
  input wire [3:0] axi_err_client;
  input wire axi_err_write;
  input wire [1:0] axi_err_resp;
  input wire [AMV_ILLEGAL_INFO_W-1:0] axi_illegal_info;
  input wire [AMV_CFG_CODE_W-1:0] config_error_code;
  input wire cnt_frames_in_inc;
  input wire cnt_frames_out_inc;
  input wire cnt_truncated_inc;
  input wire cnt_deadline_inc;
  input wire cnt_solve_fail_inc;
  input wire cnt_scene_cut_inc;
  input wire cnt_out_discard_inc;
  input wire cnt_underrun_inc;
  input wire cnt_out_wait_inc;
  input wire cnt_late_inc;
  input wire cnt_early_inc;
  input wire cnt_matches_load;
  input wire [31:0] cnt_matches_value;
  input wire cnt_solve_cycles_load;
  input wire [31:0] cnt_solve_cycles_value;
  input wire sums_load;
  input wire [AMV_SUM_COUNTER_W-1:0] sum_emitted;
  input wire [AMV_SUM_COUNTER_W-1:0] sum_retired;
  input wire [AMV_SUM_COUNTER_W-1:0] sum_late;
  input wire [AMV_SUM_COUNTER_W-1:0] sum_early;
  input wire [AMV_SUM_COUNTER_W-1:0] sum_discard;

  wire [AMV_APB_DATA_W-1:0] gold_apb_prdata;
  wire gold_apb_pready;
  wire gold_apb_pslverr;
  wire gold_irq;
  wire gold_ctrl_enable;
  wire gold_ctrl_stop;
  wire [AMV_AXI_ADDR_W-1:0] gold_scratch_base;
  wire [31:0] gold_wdog_budget;
  wire [AMV_SET_W-1:0] gold_frame_set;
  wire gold_desc_valid;
  wire [AMV_DESC_REC_W-1:0] gold_desc_data;
  wire gold_prog_wr_en;
  wire [AMV_PROG_ADDR_W-1:0] gold_prog_wr_addr;
  wire [AMV_INSTR_W-1:0] gold_prog_wr_data;
  wire [AMV_APB_DATA_W-1:0] mutant_apb_prdata;
  wire mutant_apb_pready;
  wire mutant_apb_pslverr;
  wire mutant_irq;
  wire mutant_ctrl_enable;
  wire mutant_ctrl_stop;
  wire [AMV_AXI_ADDR_W-1:0] mutant_scratch_base;
  wire [31:0] mutant_wdog_budget;
  wire [AMV_SET_W-1:0] mutant_frame_set;
  wire mutant_desc_valid;
  wire [AMV_DESC_REC_W-1:0] mutant_desc_data;
  wire mutant_prog_wr_en;
  wire [AMV_PROG_ADDR_W-1:0] mutant_prog_wr_addr;
  wire [AMV_INSTR_W-1:0] mutant_prog_wr_data;
  reg reset_seen;

  // Hold reset in the first cycle
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Original and mutant on the same inputs
  amv_regs u_gold (
      .*,
      .apb_prdata(gold_apb_prdata),
      .apb_pready(gold_apb_pready),
      .apb_pslverr(gold_apb_pslverr),
      .irq(gold_irq),
      .ctrl_enable(gold_ctrl_enable),
      .ctrl_stop(gold_ctrl_stop),
      .scratch_base(gold_scratch_base),
      .wdog_budget(gold_wdog_budget),
      .frame_set(gold_frame_set),
      .desc_valid(gold_desc_valid),
      .desc_data(gold_desc_data),
      .prog_wr_en(gold_prog_wr_en),
      .prog_wr_addr(gold_prog_wr_addr),
      .prog_wr_data(gold_prog_wr_data)
  );

  amv_regs_mutant u_mutant (
      .*,
      .apb_prdata(mutant_apb_prdata),
      .apb_pready(mutant_apb_pready),
      .apb_pslverr(mutant_apb_pslverr),
      .irq(mutant_irq),
      .ctrl_enable(mutant_ctrl_enable),
      .ctrl_stop(mutant_ctrl_stop),
      .scratch_base(mutant_scratch_base),
      .wdog_budget(mutant_wdog_budget),
      .frame_set(mutant_frame_set),
      .desc_valid(mutant_desc_valid),
      .desc_data(mutant_desc_data),
      .prog_wr_en(mutant_prog_wr_en),
      .prog_wr_addr(mutant_prog_wr_addr),
      .prog_wr_data(mutant_prog_wr_data)
  );

  // Compare the outputs
  assert property (@(posedge clk) gold_apb_prdata == mutant_apb_prdata);
  assert property (@(posedge clk) gold_apb_pready == mutant_apb_pready);
  assert property (@(posedge clk) gold_apb_pslverr == mutant_apb_pslverr);
  assert property (@(posedge clk) gold_irq == mutant_irq);
  assert property (@(posedge clk) gold_ctrl_enable == mutant_ctrl_enable);
  assert property (@(posedge clk) gold_ctrl_stop == mutant_ctrl_stop);
  assert property (@(posedge clk) gold_scratch_base == mutant_scratch_base);
  assert property (@(posedge clk) gold_wdog_budget == mutant_wdog_budget);
  assert property (@(posedge clk) gold_frame_set == mutant_frame_set);
  assert property (@(posedge clk) gold_desc_valid == mutant_desc_valid);
  assert property (@(posedge clk) gold_desc_data == mutant_desc_data);
  assert property (@(posedge clk) gold_prog_wr_en == mutant_prog_wr_en);
  assert property (@(posedge clk) gold_prog_wr_data == mutant_prog_wr_data);

  // The program RAM takes the write address only with prog_wr_en
  assert property (@(posedge clk) !gold_prog_wr_en || gold_prog_wr_addr == mutant_prog_wr_addr);

endmodule
