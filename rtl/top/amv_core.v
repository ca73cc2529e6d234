// Aude-MVS core
module amv_core (
    clk,
    rst_n,
    por_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    core_rst_sync_n,
    vin_tdata,
    vin_tuser,
    vin_tlast,
    vin_tvalid,
    vin_tready,
    vid_frame_start,
    vid_line_end,
    vid_out_delay,
    vid_step_y,
    vid_panel_h,
    vid_view_h,
    out_valid,
    out_ready,
    out_data,
    out_sof,
    out_eol,
    out_retire_grant,
    out_discard_inc,
    out_underrun_inc
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_regs.vh"
  `include "amv_if.vh"

  parameter integer INLINE = 0;

  // Client numbers as integers for port slices
  localparam integer RD_WARP_FETCH = {28'd0, AMV_RID_WARP_FETCH};
  localparam integer RD_TEXTURE = {28'd0, AMV_RID_TEXTURE};
  localparam integer RD_SOLVER0 = {28'd0, AMV_RID_SOLVER0};
  localparam integer RD_FEED_WARP = {28'd0, AMV_RID_FEED_WARP};
  localparam integer RD_ANALYSIS = {28'd0, AMV_RID_ANALYSIS};
  localparam integer WR_FRAME_WRITER = {28'd0, AMV_WID_FRAME_WRITER};
  localparam integer WR_SOLVER0 = {28'd0, AMV_WID_SOLVER0};
  localparam integer WR_WARP1 = {28'd0, AMV_WID_WARP1};
  localparam integer WR_BINNER_L = {28'd0, AMV_WID_BINNER_L};
  localparam integer WR_BINNER_R = {28'd0, AMV_WID_BINNER_R};

  input wire clk;
  input wire rst_n;
  input wire por_n;

  // APB
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [AMV_APB_ADDR_W-1:0] apb_paddr;
  input wire [AMV_APB_DATA_W-1:0] apb_pwdata;
  input wire [AMV_APB_STRB_W-1:0] apb_pstrb;
  input wire [AMV_APB_PROT_W-1:0] apb_pprot;
  output wire [AMV_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  // AXI master
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [AMV_AXI_ID_W-1:0] axi_arid;
  output wire [AMV_AXI_ADDR_W-1:0] axi_araddr;
  output wire [AMV_AXI_LEN_W-1:0] axi_arlen;
  output wire [AMV_AXI_SIZE_W-1:0] axi_arsize;
  output wire [AMV_AXI_BURST_W-1:0] axi_arburst;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [AMV_AXI_ID_W-1:0] axi_rid;
  input wire [AMV_AXI_DATA_W-1:0] axi_rdata;
  input wire [AMV_AXI_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [AMV_AXI_ID_W-1:0] axi_awid;
  output wire [AMV_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [AMV_AXI_LEN_W-1:0] axi_awlen;
  output wire [AMV_AXI_SIZE_W-1:0] axi_awsize;
  output wire [AMV_AXI_BURST_W-1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [AMV_AXI_DATA_W-1:0] axi_wdata;
  output wire [AMV_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [AMV_AXI_ID_W-1:0] axi_bid;
  input wire [AMV_AXI_RESP_W-1:0] axi_bresp;

  // Synchronized core reset, for the panel output path beside the core
  output wire core_rst_sync_n;

  // Inline video, unused in the memory-to-memory build
  input wire [AMV_VID_DATA_W-1:0] vin_tdata;
  input wire vin_tuser;
  input wire vin_tlast;
  input wire vin_tvalid;
  output wire vin_tready;
  output wire vid_frame_start;
  output wire vid_line_end;
  output wire [AMV_OUT_DELAY_FIELD_W-1:0] vid_out_delay;
  output wire [AMV_PANEL_STEP_Y_W-1:0] vid_step_y;
  output wire [AMV_PANEL_Y_W-1:0] vid_panel_h;
  output wire [AMV_VIEW_Y_W-1:0] vid_view_h;
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_VID_DATA_W-1:0] out_data;
  output wire out_sof;
  output wire out_eol;
  input wire out_retire_grant;
  input wire out_discard_inc;
  input wire out_underrun_inc;

  // Resets
  wire core_rst_n;

  // Register block
  wire ctrl_enable;
  wire ctrl_stop;
  wire [AMV_AXI_ADDR_W-1:0] scratch_base;
  wire [AMV_WDOG_BUDGET_W-1:0] wdog_budget;
  wire [AMV_SET_W-1:0] frame_set;
  wire desc_valid;
  wire desc_pop;
  wire [AMV_DESC_REC_W-1:0] desc_data;
  wire prog_wr_en;
  wire [AMV_PROG_ADDR_W-1:0] prog_wr_addr;
  wire [AMV_INSTR_W-1:0] prog_wr_data;
  wire [AMV_IRQ_W-1:0] irq_event;
  wire [AMV_CFG_CODE_W-1:0] config_error_code;

  // Scheduler
  wire slot_start;
  wire sched_idle;
  wire sched_busy;
  wire warp_valid;
  wire [AMV_IRQ_W-1:0] sched_event;
  wire cnt_frames_in_inc;
  wire cnt_frames_out_inc;
  wire vid_frame_keep;
  wire vid_sof_wait;
  wire vid_frame_end;
  wire vid_truncated;
  wire ana_vid_accept;
  wire ana_start;
  wire [AMV_SET_W-1:0] ana_set;
  wire [AMV_FRAME_W-1:0] ana_frame;
  wire ana_done;
  wire ana_truncated;
  wire ana_scene_cut;
  wire [AMV_BIN_SETS-1:0] bin_set_busy;
  wire bin_start_allowed;
  wire solve_start;
  wire [AMV_SET_W-1:0] solve_set;
  wire [AMV_FRAME_W-1:0] solve_frame;
  wire [AMV_WARP_SLOT_W-1:0] solve_warp_slot;
  wire [AMV_WARP_SLOT_W-1:0] solve_prev_slot;
  wire solve_prev_valid;
  wire solve_done;
  wire solve_failed;
  wire solve_aborted;
  wire solve_busy;
  wire solve_next_ready;
  wire render_start;
  wire [AMV_SET_W-1:0] render_set;
  wire [AMV_FRAME_W-1:0] render_frame;
  wire [AMV_WARP_SLOT_W-1:0] render_warp_slot;
  wire render_warp_valid;
  wire render_done;

  // Stage results
  wire [AMV_CNT_W-1:0] ana_matches;
  wire solve_stage_busy;
  wire [AMV_CNT_W-1:0] solve_cycles;
  wire solve_cycles_load;
  wire render_busy;
  wire map_wr_valid;
  wire map_wr_ready;
  wire map_wr_set;
  wire map_wr_view;
  wire [AMV_VERTEX_W-1:0] map_wr_vertex;
  wire [AMV_MAP_W-1:0] map_wr_saliency;
  wire [AMV_MAP_W-1:0] map_wr_edge;
  wire render_sums_load;
  wire [AMV_SUM_COUNTER_W-1:0] render_sum_emitted;
  wire [AMV_SUM_COUNTER_W-1:0] render_sum_retired;
  wire [AMV_SUM_COUNTER_W-1:0] render_sum_late;
  wire [AMV_SUM_COUNTER_W-1:0] render_sum_early;
  wire [AMV_SUM_COUNTER_W-1:0] render_sum_discard;
  wire render_late_inc;
  wire render_early_inc;
  wire render_late_event;
  wire render_out_wait;

  // Watchdog
  wire solve_abort_req;
  wire solve_abort_ack;
  wire cnt_deadline_inc;
  wire [AMV_IRQ_W-1:0] wdog_event;

  // AXI clients
  wire [AMV_RD_CLIENTS-1:0] rd_arvalid;
  wire [AMV_RD_CLIENTS-1:0] rd_arready;
  wire [AMV_RD_CLIENTS*AMV_AXI_ADDR_W-1:0] rd_araddr;
  wire [AMV_RD_CLIENTS*AMV_AXI_LEN_W-1:0] rd_arlen;
  wire [AMV_RD_CLIENTS-1:0] rd_rvalid;
  wire [AMV_AXI_DATA_W-1:0] rd_rdata;
  wire [AMV_AXI_RESP_W-1:0] rd_rresp;
  wire rd_rlast;
  wire rd_illegal_valid;
  wire [AMV_AXI_ID_W-1:0] rd_illegal_client;
  wire [AMV_AXI_CHECK_W-1:0] rd_illegal_check;
  wire [AMV_WR_CLIENTS-1:0] wr_awvalid;
  wire [AMV_WR_CLIENTS-1:0] wr_awready;
  wire [AMV_WR_CLIENTS*AMV_AXI_ADDR_W-1:0] wr_awaddr;
  wire [AMV_WR_CLIENTS*AMV_AXI_LEN_W-1:0] wr_awlen;
  wire [AMV_WR_CLIENTS-1:0] wr_wvalid;
  wire [AMV_WR_CLIENTS-1:0] wr_wready;
  wire [AMV_WR_CLIENTS*AMV_AXI_DATA_W-1:0] wr_wdata;
  wire [AMV_WR_CLIENTS*AMV_AXI_STRB_W-1:0] wr_wstrb;
  wire [AMV_WR_CLIENTS-1:0] wr_bvalid;
  wire [AMV_AXI_RESP_W-1:0] wr_bresp;
  wire wr_illegal_valid;
  wire [AMV_AXI_ID_W-1:0] wr_illegal_client;
  wire [AMV_AXI_CHECK_W-1:0] wr_illegal_check;

  // Arbiter to guard
  wire arb_arvalid;
  wire arb_arready;
  wire [AMV_AXI_ID_W-1:0] arb_arid;
  wire [AMV_AXI_ADDR_W-1:0] arb_araddr;
  wire [AMV_AXI_LEN_W-1:0] arb_arlen;
  wire arb_rvalid;
  wire arb_rready;
  wire [AMV_AXI_ID_W-1:0] arb_rid;
  wire [AMV_AXI_DATA_W-1:0] arb_rdata;
  wire [AMV_AXI_RESP_W-1:0] arb_rresp;
  wire arb_rlast;
  wire arb_awvalid;
  wire arb_awready;
  wire [AMV_AXI_ID_W-1:0] arb_awid;
  wire [AMV_AXI_ADDR_W-1:0] arb_awaddr;
  wire [AMV_AXI_LEN_W-1:0] arb_awlen;
  wire arb_wvalid;
  wire arb_wready;
  wire [AMV_AXI_DATA_W-1:0] arb_wdata;
  wire [AMV_AXI_STRB_W-1:0] arb_wstrb;
  wire arb_bvalid;
  wire arb_bready;
  wire [AMV_AXI_ID_W-1:0] arb_bid;
  wire [AMV_AXI_RESP_W-1:0] arb_bresp;
  wire axi_idle;

  // AXI error capture
  reg axi_error_event_q;
  reg [AMV_AXI_ID_W-1:0] axi_err_client_q;
  reg axi_err_write_q;
  reg [AMV_AXI_RESP_W-1:0] axi_err_resp_q;
  wire read_error;
  wire write_error;
  wire axi_illegal_event;
  wire [AMV_ILLEGAL_INFO_W-1:0] axi_illegal_info;

  // Frame stream of the inline build
  wire vid_valid;
  wire vid_ready;
  wire [AMV_VID_DATA_W-1:0] vid_data;
  wire vid_sof;
  wire vid_eol;
  wire vid_frame_allow;
  wire vid_slot_sof;
  wire vid_frame_abort;
  wire ana_vid_ready;
  wire render_vid_ready;

  // Take the core reset from the port guard, which samples rst_n and closes its core side at the
  // edge at which the core is reset
  assign core_rst_sync_n = core_rst_n;

  // Registers
  amv_regs #(
      .INLINE(INLINE)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .ctrl_enable(ctrl_enable),
      .ctrl_stop(ctrl_stop),
      .scratch_base(scratch_base),
      .wdog_budget(wdog_budget),
      .slot_start(slot_start),
      .frame_set(frame_set),
      .desc_valid(desc_valid),
      .desc_pop(desc_pop),
      .desc_data(desc_data),
      .prog_wr_en(prog_wr_en),
      .prog_wr_addr(prog_wr_addr),
      .prog_wr_data(prog_wr_data),
      .sched_idle(sched_idle),
      .sched_busy(sched_busy),
      .sched_warp_valid(warp_valid),
      .irq_event(irq_event),
      .axi_err_client(axi_err_client_q),
      .axi_err_write(axi_err_write_q),
      .axi_err_resp(axi_err_resp_q),
      .axi_illegal_info(axi_illegal_info),
      .config_error_code(config_error_code),
      .cnt_frames_in_inc(cnt_frames_in_inc),
      .cnt_frames_out_inc(cnt_frames_out_inc),
      .cnt_truncated_inc(sched_event[AMV_IRQ_TRUNCATED_BIT]),
      .cnt_deadline_inc(cnt_deadline_inc),
      .cnt_solve_fail_inc(sched_event[AMV_IRQ_SOLVE_FAIL_BIT]),
      .cnt_scene_cut_inc(sched_event[AMV_IRQ_SCENE_CUT_BIT]),
      .cnt_out_discard_inc(out_discard_inc),
      .cnt_underrun_inc(out_underrun_inc),
      .cnt_out_wait_inc(render_out_wait),
      .cnt_late_inc(render_late_inc),
      .cnt_early_inc(render_early_inc),
      .cnt_matches_load(ana_done),
      .cnt_matches_value(ana_matches),
      .cnt_solve_cycles_load(solve_cycles_load),
      .cnt_solve_cycles_value(solve_cycles),
      .sums_load(render_sums_load),
      .sum_emitted(render_sum_emitted),
      .sum_retired(render_sum_retired),
      .sum_late(render_sum_late),
      .sum_early(render_sum_early),
      .sum_discard(render_sum_discard)
  );

  // Frame scheduler
  amv_frame_sched #(
      .INLINE(INLINE)
  ) u_frame_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctrl_enable(ctrl_enable),
      .ctrl_stop(ctrl_stop),
      .axi_idle(axi_idle),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .desc_pop(desc_pop),
      .vin_sof(vid_slot_sof),
      .vin_sof_wait(vid_sof_wait),
      .vin_frame_abort(vid_frame_abort),
      .vin_frame_allow(vid_frame_allow),
      .vin_frame_keep(vid_frame_keep),
      .slot_start(slot_start),
      .frame_set(frame_set),
      .ana_start(ana_start),
      .ana_set(ana_set),
      .ana_frame(ana_frame),
      .ana_done(ana_done),
      .ana_truncated(ana_truncated),
      .ana_scene_cut(ana_scene_cut),
      .bin_set_busy(bin_set_busy),
      .bin_start_allowed(bin_start_allowed),
      .solve_start(solve_start),
      .solve_set(solve_set),
      .solve_frame(solve_frame),
      .solve_warp_slot(solve_warp_slot),
      .solve_prev_slot(solve_prev_slot),
      .solve_prev_valid(solve_prev_valid),
      .solve_done(solve_done),
      .solve_failed(solve_failed),
      .solve_aborted(solve_aborted),
      .solve_busy(solve_busy),
      .solve_next_ready(solve_next_ready),
      .render_start(render_start),
      .render_set(render_set),
      .render_frame(render_frame),
      .render_warp_slot(render_warp_slot),
      .render_warp_valid(render_warp_valid),
      .render_done(render_done),
      .sched_idle(sched_idle),
      .sched_busy(sched_busy),
      .warp_valid(warp_valid),
      .sched_event(sched_event),
      .config_error_code(config_error_code),
      .cnt_frames_in_inc(cnt_frames_in_inc),
      .cnt_frames_out_inc(cnt_frames_out_inc)
  );

  // Solve deadline
  amv_watchdog u_watchdog (
      .clk(clk),
      .rst_n(core_rst_n),
      .wdog_budget(wdog_budget),
      .solve_start(solve_start),
      .solve_done(solve_done),
      .solve_next_ready(solve_next_ready),
      .solve_abort_req(solve_abort_req),
      .solve_abort_ack(solve_abort_ack),
      .solve_aborted(solve_aborted),
      .cnt_deadline_inc(cnt_deadline_inc),
      .wdog_event(wdog_event)
  );

  // Analysis stage, fed by the frame reader or by the stream input
  amv_analysis_stage #(
      .INLINE(INLINE)
  ) u_analysis (
      .clk(clk),
      .rst_n(core_rst_n),
      .ana_start(ana_start),
      .ana_set(ana_set),
      .ana_frame(ana_frame),
      .cfg_scratch(scratch_base),
      .bin_start_allowed(bin_start_allowed),
      .ana_done(ana_done),
      .ana_truncated(ana_truncated),
      .ana_scene_cut(ana_scene_cut),
      .ana_matches(ana_matches),
      .rd_arvalid(rd_arvalid[RD_ANALYSIS]),
      .rd_arready(rd_arready[RD_ANALYSIS]),
      .rd_araddr(rd_araddr[RD_ANALYSIS*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .rd_arlen(rd_arlen[RD_ANALYSIS*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .rd_rvalid(rd_rvalid[RD_ANALYSIS]),
      .rd_rdata(rd_rdata),
      .rd_rresp(rd_rresp),
      .vid_valid(vid_valid),
      .vid_ready(vid_ready),
      .vid_accept(ana_vid_accept),
      .vid_data(vid_data),
      .vid_sof(vid_sof),
      .vid_eol(vid_eol),
      .vid_frame_end(vid_frame_end),
      .vid_truncated(vid_truncated),
      .vid_frame_abort(vid_frame_abort),
      .binl_aw_valid(wr_awvalid[WR_BINNER_L]),
      .binl_aw_ready(wr_awready[WR_BINNER_L]),
      .binl_aw_addr(wr_awaddr[WR_BINNER_L*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .binl_aw_len(wr_awlen[WR_BINNER_L*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .binl_w_valid(wr_wvalid[WR_BINNER_L]),
      .binl_w_ready(wr_wready[WR_BINNER_L]),
      .binl_w_data(wr_wdata[WR_BINNER_L*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
      .binl_w_strb(wr_wstrb[WR_BINNER_L*AMV_AXI_STRB_W+:AMV_AXI_STRB_W]),
      .binl_b_valid(wr_bvalid[WR_BINNER_L]),
      .binl_b_resp(wr_bresp),
      .binr_aw_valid(wr_awvalid[WR_BINNER_R]),
      .binr_aw_ready(wr_awready[WR_BINNER_R]),
      .binr_aw_addr(wr_awaddr[WR_BINNER_R*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .binr_aw_len(wr_awlen[WR_BINNER_R*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .binr_w_valid(wr_wvalid[WR_BINNER_R]),
      .binr_w_ready(wr_wready[WR_BINNER_R]),
      .binr_w_data(wr_wdata[WR_BINNER_R*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
      .binr_w_strb(wr_wstrb[WR_BINNER_R*AMV_AXI_STRB_W+:AMV_AXI_STRB_W]),
      .binr_b_valid(wr_bvalid[WR_BINNER_R]),
      .binr_b_resp(wr_bresp),
      .map_wr_valid(map_wr_valid),
      .map_wr_ready(map_wr_ready),
      .map_wr_set(map_wr_set),
      .map_wr_view(map_wr_view),
      .map_wr_vertex(map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge(map_wr_edge)
  );

  // Solve stage: read clients 2 to 5, write clients 1 to 4
  amv_solve_stage u_solve (
      .clk(clk),
      .rst_n(core_rst_n),
      .scratch_base(scratch_base),
      .solve_start(solve_start),
      .solve_set(solve_set),
      .solve_frame(solve_frame),
      .solve_warp_slot(solve_warp_slot),
      .solve_prev_slot(solve_prev_slot),
      .solve_prev_valid(solve_prev_valid),
      .solve_done(solve_done),
      .solve_failed(solve_failed),
      .solve_busy(solve_stage_busy),
      .solve_abort_req(solve_abort_req),
      .solve_abort_ack(solve_abort_ack),
      .solve_cycles(solve_cycles),
      .solve_cycles_load(solve_cycles_load),
      .bin_set_busy(bin_set_busy),
      .prog_wr_en(prog_wr_en),
      .prog_wr_addr(prog_wr_addr),
      .prog_wr_data(prog_wr_data),
      .map_wr_valid(map_wr_valid),
      .map_wr_ready(map_wr_ready),
      .map_wr_set(map_wr_set),
      .map_wr_view(map_wr_view),
      .map_wr_vertex(map_wr_vertex),
      .map_wr_saliency(map_wr_saliency),
      .map_wr_edge(map_wr_edge),
      .rd_arvalid(rd_arvalid[RD_FEED_WARP:RD_SOLVER0]),
      .rd_arready(rd_arready[RD_FEED_WARP:RD_SOLVER0]),
      .rd_araddr(rd_araddr[RD_SOLVER0*AMV_AXI_ADDR_W+:4*AMV_AXI_ADDR_W]),
      .rd_arlen(rd_arlen[RD_SOLVER0*AMV_AXI_LEN_W+:4*AMV_AXI_LEN_W]),
      .rd_rvalid(rd_rvalid[RD_FEED_WARP:RD_SOLVER0]),
      .rd_rdata(rd_rdata),
      .rd_rresp(rd_rresp),
      .rd_rlast(rd_rlast),
      .wr_awvalid(wr_awvalid[WR_WARP1:WR_SOLVER0]),
      .wr_awready(wr_awready[WR_WARP1:WR_SOLVER0]),
      .wr_awaddr(wr_awaddr[WR_SOLVER0*AMV_AXI_ADDR_W+:4*AMV_AXI_ADDR_W]),
      .wr_awlen(wr_awlen[WR_SOLVER0*AMV_AXI_LEN_W+:4*AMV_AXI_LEN_W]),
      .wr_wvalid(wr_wvalid[WR_WARP1:WR_SOLVER0]),
      .wr_wready(wr_wready[WR_WARP1:WR_SOLVER0]),
      .wr_wdata(wr_wdata[WR_SOLVER0*AMV_AXI_DATA_W+:4*AMV_AXI_DATA_W]),
      .wr_wstrb(wr_wstrb[WR_SOLVER0*AMV_AXI_STRB_W+:4*AMV_AXI_STRB_W]),
      .wr_bvalid(wr_bvalid[WR_WARP1:WR_SOLVER0]),
      .wr_bresp(wr_bresp)
  );

  // Render stage, from memory or from the frame stream. The stream pixel counts as valid for the
  // render only when the analysis side takes it too, because the render's ready does not wait for it.
  amv_render_stage #(
      .INLINE(INLINE)
  ) u_render (
      .clk(clk),
      .rst_n(core_rst_n),
      .rs_start(render_start),
      .rs_set(render_set),
      .rs_frame(render_frame),
      .rs_warp_slot(render_warp_slot),
      .rs_warp_valid(render_warp_valid),
      .rs_scratch(scratch_base),
      .rs_busy(render_busy),
      .rs_done(render_done),
      .rs_sums_load(render_sums_load),
      .rs_sum_emitted(render_sum_emitted),
      .rs_sum_retired(render_sum_retired),
      .rs_sum_late(render_sum_late),
      .rs_sum_early(render_sum_early),
      .rs_sum_discard(render_sum_discard),
      .rs_cnt_late_inc(render_late_inc),
      .rs_cnt_early_inc(render_early_inc),
      .rs_late_event(render_late_event),
      .wf_arvalid(rd_arvalid[RD_WARP_FETCH]),
      .wf_arready(rd_arready[RD_WARP_FETCH]),
      .wf_araddr(rd_araddr[RD_WARP_FETCH*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .wf_arlen(rd_arlen[RD_WARP_FETCH*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .wf_rvalid(rd_rvalid[RD_WARP_FETCH]),
      .tex_arvalid(rd_arvalid[RD_TEXTURE]),
      .tex_arready(rd_arready[RD_TEXTURE]),
      .tex_araddr(rd_araddr[RD_TEXTURE*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .tex_arlen(rd_arlen[RD_TEXTURE*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .tex_rvalid(rd_rvalid[RD_TEXTURE]),
      .rd_rdata(rd_rdata),
      .rd_rresp(rd_rresp),
      .rd_rlast(rd_rlast),
      .fw_awvalid(wr_awvalid[WR_FRAME_WRITER]),
      .fw_awready(wr_awready[WR_FRAME_WRITER]),
      .fw_awaddr(wr_awaddr[WR_FRAME_WRITER*AMV_AXI_ADDR_W+:AMV_AXI_ADDR_W]),
      .fw_awlen(wr_awlen[WR_FRAME_WRITER*AMV_AXI_LEN_W+:AMV_AXI_LEN_W]),
      .fw_wvalid(wr_wvalid[WR_FRAME_WRITER]),
      .fw_wready(wr_wready[WR_FRAME_WRITER]),
      .fw_wdata(wr_wdata[WR_FRAME_WRITER*AMV_AXI_DATA_W+:AMV_AXI_DATA_W]),
      .fw_wstrb(wr_wstrb[WR_FRAME_WRITER*AMV_AXI_STRB_W+:AMV_AXI_STRB_W]),
      .fw_bvalid(wr_bvalid[WR_FRAME_WRITER]),
      .fw_bresp(wr_bresp),
      .vid_valid(vid_valid & ana_vid_ready),
      .vid_ready(render_vid_ready),
      .vid_data(vid_data),
      .vid_sof(vid_sof),
      .vid_eol(vid_eol),
      .vid_frame_abort(vid_frame_abort),
      .out_retire_grant(out_retire_grant),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .out_sof(out_sof),
      .out_eol(out_eol),
      .out_wait(render_out_wait)
  );

  // Analysis stream consumer of the inline build
  assign ana_vid_ready = ana_vid_accept;

  // Broadcast the frame stream to analysis and render
  assign vid_ready = ana_vid_ready & render_vid_ready;

  // Inline video input, and the frame progress and settings that pace the panel output
  generate
    if (INLINE != 0) begin : g_inline_video
      amv_stream_in u_stream_in (
          .clk           (clk),
          .rst_n         (core_rst_n),
          .cfg_view_w    (frame_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_W_LSB+:AMV_IN_SIZE_W_W]),
          .cfg_view_h    (frame_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_IN_SIZE_H_W]),
          .si_frame_allow(vid_frame_allow),
          .si_frame_keep (vid_frame_keep),
          .vin_tdata     (vin_tdata),
          .vin_tuser     (vin_tuser),
          .vin_tlast     (vin_tlast),
          .vin_tvalid    (vin_tvalid),
          .vin_tready    (vin_tready),
          .si_valid      (vid_valid),
          .si_ready      (vid_ready),
          .si_data       (vid_data),
          .si_sof        (vid_sof),
          .si_eol        (vid_eol),
          .si_frame_start(vid_slot_sof),
          .si_frame_end  (vid_frame_end),
          .si_truncated  (vid_truncated),
          .si_frame_abort(vid_frame_abort),
          .si_sof_wait   (vid_sof_wait)
      );

      assign vid_frame_start = vid_valid & vid_ready & vid_sof;
      assign vid_line_end = vid_valid & vid_ready & vid_eol;
      // Pace the output from the set of the frame at the input, which the render of a frame that
      // ended early may not have taken yet
      assign vid_out_delay = ana_set[32*AMV_WORD_OUT_DELAY+AMV_OUT_DELAY_LINES_LSB+:AMV_OUT_DELAY_FIELD_W];
      assign vid_step_y = ana_set[32*AMV_WORD_PANEL_STEP+AMV_PANEL_STEP_Y_LSB+:AMV_PANEL_STEP_Y_W];
      assign vid_panel_h = ana_set[32*AMV_WORD_PANEL_SIZE+AMV_PANEL_SIZE_H_LSB+:AMV_PANEL_SIZE_H_W];
      assign vid_view_h = ana_set[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_IN_SIZE_H_W];
    end else begin : g_no_video
      assign vin_tready = 1'b0;
      assign vid_valid = 1'b0;
      assign vid_data = {AMV_VID_DATA_W{1'b0}};
      assign vid_sof = 1'b0;
      assign vid_eol = 1'b0;
      assign vid_slot_sof = 1'b0;
      assign vid_frame_end = 1'b0;
      assign vid_truncated = 1'b0;
      assign vid_frame_abort = 1'b0;
      assign vid_sof_wait = 1'b0;
      assign vid_frame_start = 1'b0;
      assign vid_line_end = 1'b0;
      assign vid_out_delay = {AMV_OUT_DELAY_FIELD_W{1'b0}};
      assign vid_step_y = {AMV_PANEL_STEP_Y_W{1'b0}};
      assign vid_panel_h = {AMV_PANEL_Y_W{1'b0}};
      assign vid_view_h = {AMV_VIEW_Y_W{1'b0}};
    end
  endgenerate

  // Collect events
  assign irq_event = sched_event | wdog_event | ({{(AMV_IRQ_W - 1) {1'b0}}, axi_error_event_q} << AMV_IRQ_AXI_ERROR_BIT) |
                     ({{(AMV_IRQ_W - 1) {1'b0}}, out_underrun_inc} << AMV_IRQ_UNDERRUN_BIT) |
                     ({{(AMV_IRQ_W - 1) {1'b0}}, render_late_event} << AMV_IRQ_LATE_BIT) |
                     ({{(AMV_IRQ_W - 1) {1'b0}}, axi_illegal_event} << AMV_IRQ_AXI_ILLEGAL_BIT);

  // Report illegal AXI requests; a write wins over a read in the same cycle
  assign axi_illegal_event = rd_illegal_valid | wr_illegal_valid;
  assign axi_illegal_info = wr_illegal_valid ? {wr_illegal_check, 1'b1, wr_illegal_client} :
                            {rd_illegal_check, 1'b0, rd_illegal_client};

  // Read arbiter
  amv_axi_rd_arb #(
      .CLIENTS(AMV_RD_CLIENTS)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(core_rst_n),
      .cl_arvalid(rd_arvalid),
      .cl_arready(rd_arready),
      .cl_araddr(rd_araddr),
      .cl_arlen(rd_arlen),
      .cl_rvalid(rd_rvalid),
      .cl_rdata(rd_rdata),
      .cl_rresp(rd_rresp),
      .cl_rlast(rd_rlast),
      .illegal_valid(rd_illegal_valid),
      .illegal_client(rd_illegal_client),
      .illegal_check(rd_illegal_check),
      .m_arvalid(arb_arvalid),
      .m_arready(arb_arready),
      .m_arid(arb_arid),
      .m_araddr(arb_araddr),
      .m_arlen(arb_arlen),
      .m_rvalid(arb_rvalid),
      .m_rready(arb_rready),
      .m_rid(arb_rid),
      .m_rdata(arb_rdata),
      .m_rresp(arb_rresp),
      .m_rlast(arb_rlast)
  );

  // Write arbiter
  amv_axi_wr_arb #(
      .CLIENTS(AMV_WR_CLIENTS)
  ) u_wr_arb (
      .clk(clk),
      .rst_n(core_rst_n),
      .cl_awvalid(wr_awvalid),
      .cl_awready(wr_awready),
      .cl_awaddr(wr_awaddr),
      .cl_awlen(wr_awlen),
      .cl_wvalid(wr_wvalid),
      .cl_wready(wr_wready),
      .cl_wdata(wr_wdata),
      .cl_wstrb(wr_wstrb),
      .cl_bvalid(wr_bvalid),
      .cl_bresp(wr_bresp),
      .illegal_valid(wr_illegal_valid),
      .illegal_client(wr_illegal_client),
      .illegal_check(wr_illegal_check),
      .m_awvalid(arb_awvalid),
      .m_awready(arb_awready),
      .m_awid(arb_awid),
      .m_awaddr(arb_awaddr),
      .m_awlen(arb_awlen),
      .m_wvalid(arb_wvalid),
      .m_wready(arb_wready),
      .m_wdata(arb_wdata),
      .m_wstrb(arb_wstrb),
      .m_wlast(),
      .m_bvalid(arb_bvalid),
      .m_bready(arb_bready),
      .m_bid(arb_bid),
      .m_bresp(arb_bresp)
  );

  // AXI port guard
  amv_axi_guard u_axi_guard (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .core_rst_n(core_rst_n),
      .core_arvalid(arb_arvalid),
      .core_arready(arb_arready),
      .core_arid(arb_arid),
      .core_araddr(arb_araddr),
      .core_arlen(arb_arlen),
      .core_rvalid(arb_rvalid),
      .core_rready(arb_rready),
      .core_rid(arb_rid),
      .core_rdata(arb_rdata),
      .core_rresp(arb_rresp),
      .core_rlast(arb_rlast),
      .core_awvalid(arb_awvalid),
      .core_awready(arb_awready),
      .core_awid(arb_awid),
      .core_awaddr(arb_awaddr),
      .core_awlen(arb_awlen),
      .core_wvalid(arb_wvalid),
      .core_wready(arb_wready),
      .core_wdata(arb_wdata),
      .core_wstrb(arb_wstrb),
      .core_bvalid(arb_bvalid),
      .core_bready(arb_bready),
      .core_bid(arb_bid),
      .core_bresp(arb_bresp),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(axi_arready),
      .m_axi_arid(axi_arid),
      .m_axi_araddr(axi_araddr),
      .m_axi_arlen(axi_arlen),
      .m_axi_arsize(axi_arsize),
      .m_axi_arburst(axi_arburst),
      .m_axi_rvalid(axi_rvalid),
      .m_axi_rready(axi_rready),
      .m_axi_rid(axi_rid),
      .m_axi_rdata(axi_rdata),
      .m_axi_rresp(axi_rresp),
      .m_axi_rlast(axi_rlast),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(axi_awready),
      .m_axi_awid(axi_awid),
      .m_axi_awaddr(axi_awaddr),
      .m_axi_awlen(axi_awlen),
      .m_axi_awsize(axi_awsize),
      .m_axi_awburst(axi_awburst),
      .m_axi_wvalid(axi_wvalid),
      .m_axi_wready(axi_wready),
      .m_axi_wdata(axi_wdata),
      .m_axi_wstrb(axi_wstrb),
      .m_axi_wlast(axi_wlast),
      .m_axi_bvalid(axi_bvalid),
      .m_axi_bready(axi_bready),
      .m_axi_bid(axi_bid),
      .m_axi_bresp(axi_bresp),
      .axi_idle(axi_idle)
  );

  // Capture AXI error responses; a write error wins over a read error in the same cycle
  assign read_error = arb_rvalid && arb_rready && arb_rresp[1];
  assign write_error = arb_bvalid && arb_bready && arb_bresp[1];

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      axi_error_event_q <= 1'b0;
      axi_err_client_q <= 4'd0;
      axi_err_write_q <= 1'b0;
      axi_err_resp_q <= AMV_AXI_RESP_OKAY;
    end else begin
      axi_error_event_q <= read_error || write_error;
      if (write_error) begin
        axi_err_client_q <= arb_bid;
        axi_err_write_q <= 1'b1;
        axi_err_resp_q <= arb_bresp;
      end else if (read_error) begin
        axi_err_client_q <= arb_rid;
        axi_err_write_q <= 1'b0;
        axi_err_resp_q <= arb_rresp;
      end
    end
  end

endmodule
