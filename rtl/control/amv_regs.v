// APB register block
module amv_regs (
    clk,
    rst_n,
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
    ctrl_enable,
    ctrl_stop,
    scratch_base,
    wdog_budget,
    slot_start,
    frame_set,
    desc_valid,
    desc_pop,
    desc_data,
    prog_wr_en,
    prog_wr_addr,
    prog_wr_data,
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

  parameter integer INLINE = 0;

  localparam integer SHADOW_INDEX_W = 5;
  localparam integer SUM_W = AMV_SUM_COUNTER_W;
  localparam integer SUM_HI_W = SUM_W - 32;
  localparam integer QUEUE_ADDR_W = 2;
  localparam [QUEUE_ADDR_W:0] QUEUE_FULL = 3'd4;
  localparam integer COUNT_W = 8;
  localparam [31:0] LAMBDA_RESET = 32'h4000_0000;
  localparam [4:0] PROG_PAGE = 5'b00010;
  localparam [8:0] SHADOW_PAGE = 9'h002;
  localparam [SHADOW_INDEX_W-1:0] SHADOW_INDEX_LAST = 5'd30;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  // Byte lanes of the address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_APB_ADDR_W-1:0] apb_paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMV_APB_DATA_W-1:0] apb_pwdata;
  input wire [AMV_APB_STRB_W-1:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMV_APB_PROT_W-1:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [AMV_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output reg irq;

  // Control outputs
  output wire ctrl_enable;
  output wire ctrl_stop;
  output wire [AMV_AXI_ADDR_W-1:0] scratch_base;
  output wire [AMV_WDOG_BUDGET_W-1:0] wdog_budget;

  // Frame context of the newest slot
  input wire slot_start;
  output wire [AMV_SET_W-1:0] frame_set;

  // Descriptor queue head
  output wire desc_valid;
  input wire desc_pop;
  output wire [AMV_DESC_REC_W-1:0] desc_data;

  // Program RAM write port
  output reg prog_wr_en;
  output reg [AMV_PROG_ADDR_W-1:0] prog_wr_addr;
  output reg [AMV_INSTR_W-1:0] prog_wr_data;

  // Status and events
  input wire sched_idle;
  input wire sched_busy;
  input wire sched_warp_valid;
  input wire [AMV_IRQ_W-1:0] irq_event;
  input wire [3:0] axi_err_client;
  input wire axi_err_write;
  input wire [1:0] axi_err_resp;
  input wire [AMV_ILLEGAL_INFO_W-1:0] axi_illegal_info;
  input wire [AMV_CFG_CODE_W-1:0] config_error_code;

  // Counter inputs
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
  input wire [AMV_CNT_W-1:0] cnt_matches_value;
  input wire cnt_solve_cycles_load;
  input wire [AMV_CNT_W-1:0] cnt_solve_cycles_value;
  input wire sums_load;
  input wire [SUM_W-1:0] sum_emitted;
  input wire [SUM_W-1:0] sum_retired;
  input wire [SUM_W-1:0] sum_late;
  input wire [SUM_W-1:0] sum_early;
  input wire [SUM_W-1:0] sum_discard;

  // Writable bits of each shadow word
  function [31:0] shadow_mask;
    input integer index;
    begin
      case (index)
        0: shadow_mask = 32'h07FF_07FF;
        1: shadow_mask = 32'h0000_0007;
        3: shadow_mask = 32'h007F_00FF;
        6: shadow_mask = 32'h000F_FFFF;
        7: shadow_mask = 32'h0F1F_01FF;
        8: shadow_mask = 32'h03FF_03FF;
        14: shadow_mask = 32'h0000_FFFF;
        15: shadow_mask = 32'hFFFF_000F;
        16, 17, 18, 19, 20, 21, 22, 23, 24: shadow_mask = 32'h0001_FFFF;
        25: shadow_mask = 32'h0FFF_0FFF;
        27: shadow_mask = 32'h0000_FFFF;
        28: shadow_mask = 32'h0000_FFFF;
        29: shadow_mask = 32'h003F_003F;
        30: shadow_mask = 32'h0000_03FF;
        default: shadow_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // Reset value of each shadow word
  function [31:0] shadow_reset;
    input integer index;
    begin
      case (index)
        9, 10, 11, 12, 13: shadow_reset = LAMBDA_RESET;
        default: shadow_reset = 32'h0000_0000;
      endcase
    end
  endfunction

  function [31:0] byte_mask;
    input [AMV_APB_STRB_W-1:0] strobe;
    begin
      byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  // Register state
  reg ready_q;
  reg fresh_q;
  reg [AMV_APB_DATA_W-1:0] rdata_q;
  reg error_q;

  reg enable_q;
  reg stop_q;
  reg pending_q;
  reg [AMV_IRQ_W-1:0] irq_status_q;
  reg [AMV_IRQ_W-1:0] irq_enable_q;
  reg [AMV_ERROR_INFO_W-1:0] error_info_q;
  reg [31:12] scratch_lo_q;
  reg [7:0] scratch_hi_q;
  reg [AMV_WDOG_BUDGET_W-1:0] wdog_budget_q;

  reg [31:0] desc_in_lo_q;
  reg [7:0] desc_in_hi_q;
  reg [31:0] desc_in_stride_q;
  reg [31:0] desc_out_lo_q;
  reg [7:0] desc_out_hi_q;
  reg [31:0] desc_out_stride_q;
  reg [COUNT_W-1:0] done_count_q;
  reg [COUNT_W-1:0] start_count_q;

  reg [AMV_SET_W-1:0] shadow_q;
  reg [AMV_SET_W-1:0] context_q;

  reg [31:0] prog_lo_q;
  reg [31:0] prog_hi_q;
  integer k;

  reg [31:0] cnt_frames_in_q;
  reg [31:0] cnt_frames_out_q;
  reg [31:0] cnt_truncated_q;
  reg [31:0] cnt_deadline_q;
  reg [31:0] cnt_solve_fail_q;
  reg [31:0] cnt_scene_cut_q;
  reg [31:0] cnt_matches_q;
  reg [31:0] cnt_solve_cycles_q;
  reg [31:0] cnt_out_discard_q;
  reg [31:0] cnt_underrun_q;
  reg [31:0] cnt_out_wait_q;
  reg [31:0] cnt_late_q;
  reg [31:0] cnt_early_q;
  reg [SUM_W-1:0] sum_emitted_q;
  reg [SUM_W-1:0] sum_retired_q;
  reg [SUM_W-1:0] sum_late_q;
  reg [SUM_W-1:0] sum_early_q;
  reg [SUM_W-1:0] sum_discard_q;
  reg [SUM_HI_W-1:0] hold_emitted_q;
  reg [SUM_HI_W-1:0] hold_retired_q;
  reg [SUM_HI_W-1:0] hold_late_q;
  reg [SUM_HI_W-1:0] hold_early_q;
  reg [SUM_HI_W-1:0] hold_discard_q;

  // Access decode
  wire abort_done;
  wire access;
  wire write_access;
  wire read_access;
  wire [AMV_APB_ADDR_W-1:0] word_addr;
  wire [31:0] wmask;
  wire [31:0] wdata_masked;
  wire in_shadow;
  wire [SHADOW_INDEX_W-1:0] shadow_index;
  wire in_prog;
  wire prog_high;
  wire config_writable;
  wire shadow_write;
  wire commit_write;
  wire push_write;
  wire queue_full;
  wire [QUEUE_ADDR_W:0] queue_level;
  // Fullness is taken from the level, so the push never waits on the ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AMV_DESC_REC_W-1:0] queue_in_data;
  wire take_commit;
  wire [AMV_IRQ_W-1:0] irq_clear;
  wire [AMV_IRQ_W-1:0] irq_status_next;
  wire [AMV_IRQ_W-1:0] irq_enable_next;
  wire [3:0] status_value;
  wire [31:0] desc_status_value;

  reg [31:0] shadow_read;
  reg [31:0] read_value;
  reg read_error;
  reg write_error;

  // Finish an access caught by the core reset in the first cycle after the reset, before
  // any flop here has clocked. The synchronized reset is used as data on this one path.
  assign abort_done = fresh_q & rst_n & apb_psel & apb_penable;

  assign access = apb_psel & apb_penable & ~ready_q & ~fresh_q;
  assign write_access = access & apb_pwrite;
  assign read_access = access & ~apb_pwrite;
  assign word_addr = {apb_paddr[AMV_APB_ADDR_W-1:2], 2'b00};
  assign wmask = byte_mask(apb_pstrb);
  assign wdata_masked = apb_pwdata & wmask;

  assign in_shadow = (apb_paddr[15:7] == SHADOW_PAGE) & (apb_paddr[6:2] <= SHADOW_INDEX_LAST);
  assign shadow_index = apb_paddr[6:2];
  assign in_prog = (apb_paddr[15:11] == PROG_PAGE);
  assign prog_high = apb_paddr[2];
  assign config_writable = ~enable_q & sched_idle;

  assign shadow_write = write_access & in_shadow;
  assign commit_write = write_access & (word_addr == AMV_REG_COMMIT) & apb_pstrb[0];
  assign queue_full = (queue_level == QUEUE_FULL);
  assign push_write = write_access & (word_addr == AMV_REG_DESC_PUSH) & ~queue_full;

  // APB response
  assign apb_pready = ready_q | abort_done;
  assign apb_pslverr = (ready_q & error_q) | abort_done;
  assign apb_prdata = ready_q ? rdata_q : {AMV_APB_DATA_W{1'b0}};

  // Status words
  assign status_value = {sched_warp_valid, queue_full, sched_busy, sched_idle};
  assign desc_status_value = {8'd0, start_count_q, done_count_q, 5'd0, queue_level};

  // Select a shadow word; an index past the last word reads zero
  always @(*) begin
    shadow_read = 32'd0;
    for (k = 0; k < AMV_SHADOW_WORDS; k = k + 1) begin
      if (shadow_index == k[SHADOW_INDEX_W-1:0]) begin
        shadow_read = shadow_q[32*k+:32];
      end
    end
  end

  // Read mux
  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    if (in_shadow) begin
      read_value = shadow_read;
    end else begin
      case (word_addr)
        AMV_REG_ID: read_value = AMV_ID_VALUE;
        AMV_REG_BUILD: read_value = (INLINE != 0) ? 32'd1 : 32'd0;
        AMV_REG_CTRL: read_value = {30'd0, stop_q, enable_q};
        AMV_REG_COMMIT: read_value = {31'd0, pending_q};
        AMV_REG_STATUS: read_value = {28'd0, status_value};
        AMV_REG_IRQ_STATUS: read_value = {{(32 - AMV_IRQ_W) {1'b0}}, irq_status_q};
        AMV_REG_IRQ_ENABLE: read_value = {{(32 - AMV_IRQ_W) {1'b0}}, irq_enable_q};
        AMV_REG_ERROR_INFO: read_value = {{(32 - AMV_ERROR_INFO_W) {1'b0}}, error_info_q};
        AMV_REG_SCRATCH_LO: read_value = {scratch_lo_q, 12'd0};
        AMV_REG_SCRATCH_HI: read_value = {24'd0, scratch_hi_q};
        AMV_REG_WDOG_BUDGET: read_value = wdog_budget_q;
        AMV_REG_DESC_IN_LO: read_value = desc_in_lo_q;
        AMV_REG_DESC_IN_HI: read_value = {24'd0, desc_in_hi_q};
        AMV_REG_DESC_IN_STRIDE: read_value = desc_in_stride_q;
        AMV_REG_DESC_OUT_LO: read_value = desc_out_lo_q;
        AMV_REG_DESC_OUT_HI: read_value = {24'd0, desc_out_hi_q};
        AMV_REG_DESC_OUT_STRIDE: read_value = desc_out_stride_q;
        AMV_REG_DESC_STATUS: read_value = desc_status_value;
        AMV_REG_CNT_FRAMES_IN: read_value = cnt_frames_in_q;
        AMV_REG_CNT_FRAMES_OUT: read_value = cnt_frames_out_q;
        AMV_REG_CNT_TRUNCATED: read_value = cnt_truncated_q;
        AMV_REG_CNT_DEADLINE: read_value = cnt_deadline_q;
        AMV_REG_CNT_SOLVE_FAIL: read_value = cnt_solve_fail_q;
        AMV_REG_CNT_SCENE_CUT: read_value = cnt_scene_cut_q;
        AMV_REG_CNT_MATCHES: read_value = cnt_matches_q;
        AMV_REG_CNT_SOLVE_CYCLES: read_value = cnt_solve_cycles_q;
        AMV_REG_CNT_OUT_DISCARD: read_value = cnt_out_discard_q;
        AMV_REG_CNT_UNDERRUN: read_value = cnt_underrun_q;
        AMV_REG_CNT_OUT_WAIT: read_value = cnt_out_wait_q;
        AMV_REG_SUM_EMITTED_LO: read_value = sum_emitted_q[31:0];
        AMV_REG_SUM_EMITTED_HI: read_value = {{(32 - SUM_HI_W) {1'b0}}, hold_emitted_q};
        AMV_REG_SUM_RETIRED_LO: read_value = sum_retired_q[31:0];
        AMV_REG_SUM_RETIRED_HI: read_value = {{(32 - SUM_HI_W) {1'b0}}, hold_retired_q};
        AMV_REG_SUM_LATE_LO: read_value = sum_late_q[31:0];
        AMV_REG_SUM_LATE_HI: read_value = {{(32 - SUM_HI_W) {1'b0}}, hold_late_q};
        AMV_REG_SUM_EARLY_LO: read_value = sum_early_q[31:0];
        AMV_REG_SUM_EARLY_HI: read_value = {{(32 - SUM_HI_W) {1'b0}}, hold_early_q};
        AMV_REG_SUM_DISCARD_LO: read_value = sum_discard_q[31:0];
        AMV_REG_SUM_DISCARD_HI: read_value = {{(32 - SUM_HI_W) {1'b0}}, hold_discard_q};
        AMV_REG_CNT_LATE: read_value = cnt_late_q;
        AMV_REG_CNT_EARLY: read_value = cnt_early_q;
        default: read_error = 1'b1;
      endcase
    end
  end

  // Write checks
  always @(*) begin
    write_error = 1'b0;
    if (in_shadow) begin
      write_error = 1'b0;
    end else if (in_prog) begin
      write_error = ~config_writable;
    end else begin
      case (word_addr)
        AMV_REG_CTRL,
        AMV_REG_COMMIT,
        AMV_REG_IRQ_STATUS,
        AMV_REG_IRQ_ENABLE,
        AMV_REG_WDOG_BUDGET,
        AMV_REG_DESC_IN_LO,
        AMV_REG_DESC_IN_HI,
        AMV_REG_DESC_IN_STRIDE,
        AMV_REG_DESC_OUT_LO,
        AMV_REG_DESC_OUT_HI,
        AMV_REG_DESC_OUT_STRIDE:
        write_error = 1'b0;
        AMV_REG_SCRATCH_LO, AMV_REG_SCRATCH_HI: write_error = ~config_writable;
        AMV_REG_DESC_PUSH: write_error = queue_full;
        default: write_error = 1'b1;
      endcase
    end
  end

  // Access phase and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      fresh_q <= 1'b1;
      rdata_q <= {AMV_APB_DATA_W{1'b0}};
      error_q <= 1'b0;
    end else begin
      fresh_q <= 1'b0;
      ready_q <= access;
      if (read_access) begin
        rdata_q <= read_error ? 32'd0 : read_value;
        error_q <= read_error;
      end else if (write_access) begin
        rdata_q <= 32'd0;
        error_q <= write_error;
      end
    end
  end

  // Control and configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      stop_q <= 1'b0;
      irq_enable_q <= {AMV_IRQ_W{1'b0}};
      scratch_lo_q <= 20'd0;
      scratch_hi_q <= 8'd0;
      wdog_budget_q <= 32'd0;
      desc_in_lo_q <= 32'd0;
      desc_in_hi_q <= 8'd0;
      desc_in_stride_q <= 32'd0;
      desc_out_lo_q <= 32'd0;
      desc_out_hi_q <= 8'd0;
      desc_out_stride_q <= 32'd0;
    end else if (write_access && !in_shadow) begin
      case (word_addr)
        AMV_REG_CTRL: begin
          if (apb_pstrb[0]) begin
            enable_q <= apb_pwdata[AMV_CTRL_ENABLE_BIT];
            stop_q   <= apb_pwdata[AMV_CTRL_STOP_BIT];
          end
        end
        AMV_REG_IRQ_ENABLE:
        irq_enable_q <= (irq_enable_q & ~wmask[AMV_IRQ_W-1:0]) | wdata_masked[AMV_IRQ_W-1:0];
        AMV_REG_SCRATCH_LO: begin
          if (config_writable) begin
            scratch_lo_q <= (scratch_lo_q & ~wmask[31:12]) | wdata_masked[31:12];
          end
        end
        AMV_REG_SCRATCH_HI: begin
          if (config_writable && apb_pstrb[0]) begin
            scratch_hi_q <= apb_pwdata[7:0];
          end
        end
        AMV_REG_WDOG_BUDGET: wdog_budget_q <= (wdog_budget_q & ~wmask) | wdata_masked;
        AMV_REG_DESC_IN_LO: desc_in_lo_q <= (desc_in_lo_q & ~wmask) | wdata_masked;
        AMV_REG_DESC_IN_HI: begin
          if (apb_pstrb[0]) begin
            desc_in_hi_q <= apb_pwdata[7:0];
          end
        end
        AMV_REG_DESC_IN_STRIDE: desc_in_stride_q <= (desc_in_stride_q & ~wmask) | wdata_masked;
        AMV_REG_DESC_OUT_LO: desc_out_lo_q <= (desc_out_lo_q & ~wmask) | wdata_masked;
        AMV_REG_DESC_OUT_HI: begin
          if (apb_pstrb[0]) begin
            desc_out_hi_q <= apb_pwdata[7:0];
          end
        end
        AMV_REG_DESC_OUT_STRIDE: desc_out_stride_q <= (desc_out_stride_q & ~wmask) | wdata_masked;
        default: ;
      endcase
    end
  end

  // Shadow set and commit. A slot start samples the set before a write in the same cycle,
  // and a write clears PENDING only when the slot start has not just taken it.
  assign take_commit = slot_start & pending_q;

  genvar word;
  generate
    for (word = 0; word < AMV_SHADOW_WORDS; word = word + 1) begin : g_shadow
      localparam [31:0] MASK = shadow_mask(word);
      localparam [31:0] RESET = shadow_reset(word);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q[32*word+:32] <= RESET;
        end else if (shadow_write && (shadow_index == word)) begin
          shadow_q[32*word+:32] <= ((shadow_q[32*word+:32] & ~wmask) | wdata_masked) & MASK;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          context_q[32*word+:32] <= RESET;
        end else if (take_commit) begin
          context_q[32*word+:32] <= shadow_q[32*word+:32];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (commit_write) begin
      pending_q <= apb_pwdata[AMV_COMMIT_PENDING_BIT];
    end else if (shadow_write || slot_start) begin
      pending_q <= 1'b0;
    end
  end

  assign frame_set = context_q;

  // Interrupt status, a new event wins over a clear in the same cycle
  assign irq_clear = (write_access && (word_addr == AMV_REG_IRQ_STATUS)) ?
                     wdata_masked[AMV_IRQ_W-1:0] : {AMV_IRQ_W{1'b0}};
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_next = (write_access && (word_addr == AMV_REG_IRQ_ENABLE)) ?
                           ((irq_enable_q & ~wmask[AMV_IRQ_W-1:0]) | wdata_masked[AMV_IRQ_W-1:0]) :
                           irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {AMV_IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // Error details
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_info_q <= {AMV_ERROR_INFO_W{1'b0}};
    end else begin
      if (irq_event[AMV_IRQ_AXI_ERROR_BIT]) begin
        error_info_q[6:0] <= {axi_err_resp, axi_err_write, axi_err_client};
      end
      if (irq_event[AMV_IRQ_CONFIG_ERROR_BIT]) begin
        error_info_q[15:8] <= config_error_code;
      end
      if (irq_event[AMV_IRQ_AXI_ILLEGAL_BIT]) begin
        error_info_q[AMV_ERROR_INFO_W-1:AMV_ERROR_INFO_ILLEGAL_CLIENT_LSB] <= axi_illegal_info;
      end
    end
  end

  // Descriptor queue
  assign queue_in_data = {
    apb_pwdata[AMV_DESC_FLUSH_BIT] & apb_pstrb[0],
    desc_out_stride_q,
    desc_out_hi_q,
    desc_out_lo_q,
    desc_in_stride_q,
    desc_in_hi_q,
    desc_in_lo_q
  };

  amv_sync_fifo #(
      .WIDTH (AMV_DESC_REC_W),
      .DEPTH (AMV_DESC_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_write),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_data),
      .level    (queue_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q  <= {COUNT_W{1'b0}};
      start_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (cnt_frames_out_inc) begin
        done_count_q <= done_count_q + 1'b1;
      end
      if (slot_start) begin
        start_count_q <= start_count_q + 1'b1;
      end
    end
  end

  // Program window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_lo_q <= 32'd0;
      prog_hi_q <= 32'd0;
      prog_wr_en <= 1'b0;
      prog_wr_addr <= {AMV_PROG_ADDR_W{1'b0}};
      prog_wr_data <= {AMV_INSTR_W{1'b0}};
    end else begin
      prog_wr_en <= 1'b0;
      if (write_access && in_prog && config_writable) begin
        if (prog_high) begin
          prog_hi_q <= (prog_hi_q & ~wmask) | wdata_masked;
          prog_wr_en <= 1'b1;
          prog_wr_addr <= apb_paddr[AMV_PROG_ADDR_W+2:3];
          prog_wr_data <= {(prog_hi_q & ~wmask) | wdata_masked, prog_lo_q};
        end else begin
          prog_lo_q <= (prog_lo_q & ~wmask) | wdata_masked;
        end
      end
    end
  end

  // Event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_frames_in_q <= 32'd0;
      cnt_frames_out_q <= 32'd0;
      cnt_truncated_q <= 32'd0;
      cnt_deadline_q <= 32'd0;
      cnt_solve_fail_q <= 32'd0;
      cnt_scene_cut_q <= 32'd0;
      cnt_out_discard_q <= 32'd0;
      cnt_underrun_q <= 32'd0;
      cnt_out_wait_q <= 32'd0;
      cnt_late_q <= 32'd0;
      cnt_early_q <= 32'd0;
      cnt_matches_q <= 32'd0;
      cnt_solve_cycles_q <= 32'd0;
    end else begin
      if (cnt_frames_in_inc) cnt_frames_in_q <= cnt_frames_in_q + 1'b1;
      if (cnt_frames_out_inc) cnt_frames_out_q <= cnt_frames_out_q + 1'b1;
      if (cnt_truncated_inc) cnt_truncated_q <= cnt_truncated_q + 1'b1;
      if (cnt_deadline_inc) cnt_deadline_q <= cnt_deadline_q + 1'b1;
      if (cnt_solve_fail_inc) cnt_solve_fail_q <= cnt_solve_fail_q + 1'b1;
      if (cnt_scene_cut_inc) cnt_scene_cut_q <= cnt_scene_cut_q + 1'b1;
      if (cnt_out_discard_inc) cnt_out_discard_q <= cnt_out_discard_q + 1'b1;
      if (cnt_underrun_inc) cnt_underrun_q <= cnt_underrun_q + 1'b1;
      if (cnt_out_wait_inc) cnt_out_wait_q <= cnt_out_wait_q + 1'b1;
      if (cnt_late_inc) cnt_late_q <= cnt_late_q + 1'b1;
      if (cnt_early_inc) cnt_early_q <= cnt_early_q + 1'b1;
      if (cnt_matches_load) cnt_matches_q <= cnt_matches_value;
      if (cnt_solve_cycles_load) cnt_solve_cycles_q <= cnt_solve_cycles_value;
    end
  end

  // Weight sums of the last output frame, high words held by a low-word read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_emitted_q <= {SUM_W{1'b0}};
      sum_retired_q <= {SUM_W{1'b0}};
      sum_late_q <= {SUM_W{1'b0}};
      sum_early_q <= {SUM_W{1'b0}};
      sum_discard_q <= {SUM_W{1'b0}};
    end else if (sums_load) begin
      sum_emitted_q <= sum_emitted;
      sum_retired_q <= sum_retired;
      sum_late_q <= sum_late;
      sum_early_q <= sum_early;
      sum_discard_q <= sum_discard;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_emitted_q <= {SUM_HI_W{1'b0}};
      hold_retired_q <= {SUM_HI_W{1'b0}};
      hold_late_q <= {SUM_HI_W{1'b0}};
      hold_early_q <= {SUM_HI_W{1'b0}};
      hold_discard_q <= {SUM_HI_W{1'b0}};
    end else if (read_access) begin
      if (word_addr == AMV_REG_SUM_EMITTED_LO) hold_emitted_q <= sum_emitted_q[SUM_W-1:32];
      if (word_addr == AMV_REG_SUM_RETIRED_LO) hold_retired_q <= sum_retired_q[SUM_W-1:32];
      if (word_addr == AMV_REG_SUM_LATE_LO) hold_late_q <= sum_late_q[SUM_W-1:32];
      if (word_addr == AMV_REG_SUM_EARLY_LO) hold_early_q <= sum_early_q[SUM_W-1:32];
      if (word_addr == AMV_REG_SUM_DISCARD_LO) hold_discard_q <= sum_discard_q[SUM_W-1:32];
    end
  end

  // Outputs
  assign ctrl_enable = enable_q;
  assign ctrl_stop = stop_q;
  assign scratch_base = {scratch_hi_q, scratch_lo_q, 12'd0};
  assign wdog_budget = wdog_budget_q;

endmodule
