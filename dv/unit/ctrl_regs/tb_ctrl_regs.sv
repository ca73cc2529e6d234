// Register block testbench
module tb_ctrl_regs;

  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"

  localparam int SHADOW_WORDS = 31;
  localparam logic [15:0] SHADOW_BASE = 16'h0100;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic ctrl_enable;
  logic ctrl_stop;
  logic [39:0] scratch_base;
  logic [31:0] wdog_budget;
  logic slot_start = 1'b0;
  logic [AMV_SET_W-1:0] frame_set;
  logic desc_valid;
  logic desc_pop = 1'b0;
  logic [AMV_DESC_REC_W-1:0] desc_data;
  logic prog_wr_en;
  logic [7:0] prog_wr_addr;
  logic [63:0] prog_wr_data;
  logic sched_idle = 1'b1;
  logic sched_busy = 1'b0;
  logic sched_warp_valid = 1'b0;
  logic [AMV_IRQ_W-1:0] irq_event = '0;
  logic [3:0] axi_err_client = '0;
  logic axi_err_write = 1'b0;
  logic [1:0] axi_err_resp = '0;
  logic [AMV_ILLEGAL_INFO_W-1:0] axi_illegal_info = '0;
  logic [7:0] config_error_code = '0;
  logic [10:0] cnt_inc = '0;
  logic cnt_matches_load = 1'b0;
  logic [31:0] cnt_matches_value = '0;
  logic cnt_solve_cycles_load = 1'b0;
  logic [31:0] cnt_solve_cycles_value = '0;
  logic sums_load = 1'b0;
  logic [47:0] sums[5];

  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  amv_regs #(
      .INLINE(0)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (psel),
      .apb_penable           (penable),
      .apb_pwrite            (pwrite),
      .apb_paddr             (paddr),
      .apb_pwdata            (pwdata),
      .apb_pstrb             (pstrb),
      .apb_pprot             (3'b000),
      .apb_prdata            (prdata),
      .apb_pready            (pready),
      .apb_pslverr           (pslverr),
      .irq                   (irq),
      .ctrl_enable           (ctrl_enable),
      .ctrl_stop             (ctrl_stop),
      .scratch_base          (scratch_base),
      .wdog_budget           (wdog_budget),
      .slot_start            (slot_start),
      .frame_set             (frame_set),
      .desc_valid            (desc_valid),
      .desc_pop              (desc_pop),
      .desc_data             (desc_data),
      .prog_wr_en            (prog_wr_en),
      .prog_wr_addr          (prog_wr_addr),
      .prog_wr_data          (prog_wr_data),
      .sched_idle            (sched_idle),
      .sched_busy            (sched_busy),
      .sched_warp_valid      (sched_warp_valid),
      .irq_event             (irq_event),
      .axi_err_client        (axi_err_client),
      .axi_err_write         (axi_err_write),
      .axi_err_resp          (axi_err_resp),
      .axi_illegal_info      (axi_illegal_info),
      .config_error_code     (config_error_code),
      .cnt_frames_in_inc     (cnt_inc[0]),
      .cnt_frames_out_inc    (cnt_inc[1]),
      .cnt_truncated_inc     (cnt_inc[2]),
      .cnt_deadline_inc      (cnt_inc[3]),
      .cnt_solve_fail_inc    (cnt_inc[4]),
      .cnt_scene_cut_inc     (cnt_inc[5]),
      .cnt_out_discard_inc   (cnt_inc[6]),
      .cnt_underrun_inc      (cnt_inc[7]),
      .cnt_out_wait_inc      (cnt_inc[10]),
      .cnt_late_inc          (cnt_inc[8]),
      .cnt_early_inc         (cnt_inc[9]),
      .cnt_matches_load      (cnt_matches_load),
      .cnt_matches_value     (cnt_matches_value),
      .cnt_solve_cycles_load (cnt_solve_cycles_load),
      .cnt_solve_cycles_value(cnt_solve_cycles_value),
      .sums_load             (sums_load),
      .sum_emitted           (sums[0]),
      .sum_retired           (sums[1]),
      .sum_late              (sums[2]),
      .sum_early             (sums[3]),
      .sum_discard           (sums[4])
  );


  // Scoreboard, written from the register map
  logic [31:0] sb_shadow[SHADOW_WORDS];
  logic [31:0] sb_context[SHADOW_WORDS];
  logic sb_pending;
  int sb_prog_writes;
  logic [7:0] sb_prog_addr;
  logic [63:0] sb_prog_data;

  function automatic logic [31:0] field_mask(int word);
    case (word)
      0: return 32'h07FF_07FF;
      1: return 32'h0000_0007;
      3: return 32'h007F_00FF;
      6: return 32'h000F_FFFF;
      7: return 32'h0F1F_01FF;
      8: return 32'h03FF_03FF;
      14, 27, 28: return 32'h0000_FFFF;
      15: return 32'hFFFF_000F;
      16, 17, 18, 19, 20, 21, 22, 23, 24: return 32'h0001_FFFF;
      25: return 32'h0FFF_0FFF;
      29: return 32'h003F_003F;
      30: return 32'h0000_03FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] reset_word(int word);
    return (word >= 9 && word <= 13) ? 32'h4000_0000 : 32'h0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic model_reset();
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      sb_shadow[word] = reset_word(word);
      sb_context[word] = reset_word(word);
    end
    sb_pending = 1'b0;
  endtask

  always @(posedge clk) begin
    if (prog_wr_en) begin
      sb_prog_writes++;
      sb_prog_addr = prog_wr_addr;
      sb_prog_data = prog_wr_data;
    end
  end

  // Stop a hung run
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "ctrl_regs: watchdog expired");
  end

  // APB transfer. A write takes effect at the end of the first access cycle, where the
  // hook pulses the slot start or an interrupt event if asked.
  logic hook_slot = 1'b0;
  logic [AMV_IRQ_W-1:0] hook_event = '0;
  logic [AMV_IRQ_W-1:0] late_event = '0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'd0;
    pstrb <= write ? strb : 4'd0;
    @(posedge clk);
    penable <= 1'b1;
    slot_start <= hook_slot;
    irq_event <= hook_event;
    waits = 0;
    do begin
      @(posedge clk);
      slot_start <= 1'b0;
      irq_event <= (waits == 0) ? late_event : '0;
      waits++;
      if (waits > 20) $fatal(1, "ctrl_regs: no pready at 0x%04h", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;

    // Leave one idle cycle, so that no two assignments to psel meet in one time step
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    irq_event <= '0;
    hook_slot = 1'b0;
    hook_event = '0;
    late_event = '0;
    checks++;
    if (waits != 2) begin
      $error("ctrl_regs: %0d access cycles at 0x%04h, expected 2", waits, addr);
      errors++;
    end
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      $error("ctrl_regs: %s is 0x%08h, expected 0x%08h", what, got, want);
      errors++;
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic err_want = 1'b0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check($sformatf("pslverr of write 0x%04h", addr), {31'd0, err}, {31'd0, err_want});
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] want, input logic err_want = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
    check($sformatf("read 0x%04h", addr), rdata, want);
    check($sformatf("pslverr of read 0x%04h", addr), {31'd0, err}, {31'd0, err_want});
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
  endtask

  // Shadow write through the model
  task automatic shadow_write(input int word, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                              input bit with_slot = 1'b0);
    logic [31:0] mask = strobe_mask(strb);
    hook_slot = with_slot;
    write(SHADOW_BASE + 16'(4 * word), data, 1'b0, strb);
    if (with_slot && sb_pending) begin
      sb_context = sb_shadow;
    end
    sb_shadow[word] = ((sb_shadow[word] & ~mask) | (data & mask)) & field_mask(word);
    sb_pending = 1'b0;
  endtask

  task automatic commit_write(input logic value, input bit with_slot = 1'b0);
    hook_slot = with_slot;
    write(AMV_REG_COMMIT, {31'd0, value});
    if (with_slot && sb_pending) begin
      sb_context = sb_shadow;
    end
    sb_pending = value;
  endtask

  task automatic pulse_slot();
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    if (sb_pending) begin
      sb_context = sb_shadow;
    end
    sb_pending = 1'b0;
    @(posedge clk);
  endtask

  task automatic check_context(input string what);
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      check($sformatf("%s, context word %0d", what, word), frame_set[32*word+:32], sb_context[word]);
    end
    read_check(AMV_REG_COMMIT, {31'd0, sb_pending});
  endtask

  task automatic check_shadow_readback();
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      read_check(SHADOW_BASE + 16'(4 * word), sb_shadow[word]);
    end
  endtask

  task automatic pulse_counters(input logic [10:0] which);
    cnt_inc <= which;
    @(posedge clk);
    cnt_inc <= '0;
    @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    @(posedge clk);
  endtask

  // Tests
  task automatic test_read_write();
    logic [31:0] value;
    $display("ctrl_regs: read, write and byte strobes");
    write(AMV_REG_WDOG_BUDGET, 32'hA5A5_1234);
    read_check(AMV_REG_WDOG_BUDGET, 32'hA5A5_1234);
    write(AMV_REG_WDOG_BUDGET, 32'h00FF_0000, 1'b0, 4'b0100);
    read_check(AMV_REG_WDOG_BUDGET, 32'hA5FF_1234);
    write(AMV_REG_WDOG_BUDGET, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    read_check(AMV_REG_WDOG_BUDGET, 32'hA5FF_1234);
    check("wdog_budget output", wdog_budget, 32'hA5FF_1234);
    write(AMV_REG_SCRATCH_LO, 32'hFEDC_BA98);
    write(AMV_REG_SCRATCH_HI, 32'h0000_00C3);
    read_check(AMV_REG_SCRATCH_LO, 32'hFEDC_B000);
    read_check(AMV_REG_SCRATCH_HI, 32'h0000_00C3);
    check("scratch_base low", scratch_base[31:0], 32'hFEDC_B000);
    check("scratch_base high", {24'd0, scratch_base[39:32]}, 32'hC3);
    write(AMV_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0, 4'b0001);
    read_check(AMV_REG_IRQ_ENABLE, 32'h0000_00FF);
    write(AMV_REG_IRQ_ENABLE, 32'h0);
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      shadow_write(word, $urandom());
      shadow_write(word, $urandom(), 4'(1 << (word % 4)));
    end
    check_shadow_readback();
    read_check(AMV_REG_ID, AMV_ID_VALUE);
    read(AMV_REG_BUILD, value);
    check("BUILD", value, 32'd0);
  endtask

  task automatic test_errors();
    $display("ctrl_regs: pslverr cases");
    write(AMV_REG_ID, 32'hFFFF_FFFF, 1'b1);
    write(AMV_REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    write(AMV_REG_DESC_STATUS, 32'hFFFF_FFFF, 1'b1);
    write(AMV_REG_CNT_FRAMES_IN, 32'hFFFF_FFFF, 1'b1);
    write(16'h0030, 32'h1, 1'b1);
    read_check(16'h0030, 32'd0, 1'b1);
    read_check(16'h0180, 32'd0, 1'b1);
    read_check(AMV_REG_DESC_PUSH, 32'd0, 1'b1);
    read_check(16'h1000, 32'd0, 1'b1);

    // Refuse RW* and program writes while enabled or busy
    write(AMV_REG_SCRATCH_LO, 32'h0000_1000);
    write(AMV_REG_CTRL, 32'h1);
    check("ctrl_enable", {31'd0, ctrl_enable}, 32'd1);
    write(AMV_REG_SCRATCH_LO, 32'h0000_2000, 1'b1);
    write(AMV_REG_SCRATCH_HI, 32'h0000_0011, 1'b1);
    write(16'h1004, 32'h1, 1'b1);
    write(AMV_REG_CTRL, 32'h2);
    check("ctrl_stop", {31'd0, ctrl_stop}, 32'd1);
    sched_idle <= 1'b0;
    sched_busy <= 1'b1;
    write(AMV_REG_SCRATCH_LO, 32'h0000_3000, 1'b1);
    write(16'h1004, 32'h1, 1'b1);
    read_check(AMV_REG_STATUS, 32'h2);
    sched_idle <= 1'b1;
    sched_busy <= 1'b0;
    write(AMV_REG_CTRL, 32'h0);
    read_check(AMV_REG_SCRATCH_LO, 32'h0000_1000);
    read_check(AMV_REG_STATUS, 32'h1);
  endtask

  task automatic test_program();
    int writes;
    $display("ctrl_regs: program window");
    writes = sb_prog_writes;
    write(16'h1000 + 16'd8 * 16'd17, 32'h0123_4567);
    write(16'h1004 + 16'd8 * 16'd17, 32'h89AB_CDEF);
    @(posedge clk);
    check("program writes", sb_prog_writes - writes, 1);
    check("program address", {24'd0, sb_prog_addr}, 17);
    check("program data low", sb_prog_data[31:0], 32'h0123_4567);
    check("program data high", sb_prog_data[63:32], 32'h89AB_CDEF);
    write(16'h17F8, 32'h0000_00AA, 1'b0, 4'b0001);
    write(16'h17FC, 32'h5500_0000, 1'b0, 4'b1000);
    @(posedge clk);
    check("program writes", sb_prog_writes - writes, 2);
    check("program address", {24'd0, sb_prog_addr}, 255);
    check("program data low", sb_prog_data[31:0], 32'h0123_45AA);
    check("program data high", sb_prog_data[63:32], 32'h55AB_CDEF);
    write(AMV_REG_CTRL, 32'h1);
    write(16'h1004, 32'h1, 1'b1);
    write(AMV_REG_CTRL, 32'h0);
    @(posedge clk);
    check("program writes while enabled", sb_prog_writes - writes, 2);
  endtask

  task automatic test_irq();
    logic [31:0] value;
    $display("ctrl_regs: interrupt status, enable and W1C");
    irq_event <= 11'h7FF;
    @(posedge clk);
    irq_event <= '0;
    @(posedge clk);
    read_check(AMV_REG_IRQ_STATUS, 32'h7FF);
    check("irq with nothing enabled", {31'd0, irq}, 32'd0);
    write(AMV_REG_IRQ_ENABLE, 32'h004);
    check("irq with DEADLINE enabled", {31'd0, irq}, 32'd1);
    write(AMV_REG_IRQ_STATUS, 32'h004);
    read_check(AMV_REG_IRQ_STATUS, 32'h7FB);
    check("irq after clear", {31'd0, irq}, 32'd0);

    // Clear and new event in the same cycle: the bit stays set
    hook_event = 11'h010;
    write(AMV_REG_IRQ_STATUS, 32'h7FF);
    read_check(AMV_REG_IRQ_STATUS, 32'h010);

    // Event one cycle after the clear took effect
    late_event = 11'h020;
    write(AMV_REG_IRQ_STATUS, 32'h030);
    read_check(AMV_REG_IRQ_STATUS, 32'h020);
    write(AMV_REG_IRQ_STATUS, 32'h020, 1'b0, 4'b0010);
    read_check(AMV_REG_IRQ_STATUS, 32'h020);
    write(AMV_REG_IRQ_STATUS, 32'h020);
    read_check(AMV_REG_IRQ_STATUS, 32'h000);
    write(AMV_REG_IRQ_ENABLE, 32'h000);

    // Error details
    axi_err_client <= 4'd6;
    axi_err_write <= 1'b1;
    axi_err_resp <= 2'd3;
    config_error_code <= 8'd5;
    irq_event <= 11'h030;
    @(posedge clk);
    irq_event <= '0;
    axi_err_client <= 4'd1;
    config_error_code <= 8'd2;
    @(posedge clk);
    read_check(AMV_REG_ERROR_INFO, 32'h0000_0576);
    write(AMV_REG_IRQ_STATUS, 32'h7FF);

    // Illegal request: client 5, read, not aligned and across a page, kept beside the other fields
    $display("ctrl_regs: illegal AXI request report");
    axi_illegal_info <= 8'hA5;
    irq_event <= 11'h400;
    @(posedge clk);
    irq_event <= '0;
    axi_illegal_info <= 8'h00;
    @(posedge clk);
    read_check(AMV_REG_IRQ_STATUS, 32'h400);
    read_check(AMV_REG_ERROR_INFO, 32'h00A5_0576);
    check("irq with AXI_ILLEGAL disabled", {31'd0, irq}, 32'd0);
    write(AMV_REG_IRQ_ENABLE, 32'h400);
    check("irq with AXI_ILLEGAL enabled", {31'd0, irq}, 32'd1);
    write(AMV_REG_IRQ_STATUS, 32'h400);
    check("irq after AXI_ILLEGAL clear", {31'd0, irq}, 32'd0);
    write(AMV_REG_IRQ_ENABLE, 32'h000);

    // A later report replaces the fields: client 3, write, over 16 beats
    axi_illegal_info <= 8'h53;
    irq_event <= 11'h400;
    @(posedge clk);
    irq_event <= '0;
    @(posedge clk);
    read_check(AMV_REG_ERROR_INFO, 32'h0053_0576);

    // Info with no event is ignored, and an AXI error leaves the illegal fields alone
    axi_illegal_info <= 8'hFF;
    axi_err_client <= 4'd2;
    axi_err_write <= 1'b0;
    axi_err_resp <= 2'd2;
    irq_event <= 11'h020;
    @(posedge clk);
    irq_event <= '0;
    axi_illegal_info <= 8'h00;
    @(posedge clk);
    read_check(AMV_REG_ERROR_INFO, 32'h0053_0542);
    write(AMV_REG_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic test_commit();
    logic [31:0] value;
    $display("ctrl_regs: shadow commit at slot start");

    // No commit: the context keeps the previous set
    pulse_slot();
    check_context("slot start without commit");

    // Commit then slot start
    shadow_write(0, 32'h0438_0780);
    shadow_write(3, 32'h0012_0020);
    commit_write(1'b1);
    read_check(AMV_REG_COMMIT, 32'd1);
    pulse_slot();
    check_context("slot start with commit");

    // Withdraw a commit
    shadow_write(29, 32'h0010_000C);
    commit_write(1'b1);
    commit_write(1'b0);
    pulse_slot();
    check_context("withdrawn commit");

    // A shadow write clears a pending commit
    commit_write(1'b1);
    shadow_write(27, 32'h0000_5123);
    read_check(AMV_REG_COMMIT, 32'd0);
    pulse_slot();
    check_context("shadow write after commit");

    // Mixed set: A1 B1 C1 N1, commit, N2, slot start must not mix N2 with A1 B1 C1
    shadow_write(0, 32'h0100_0200);
    shadow_write(3, 32'h0008_0010);
    shadow_write(25, 32'h0200_0400);
    shadow_write(29, 32'h0000_000B);
    commit_write(1'b1);
    shadow_write(29, 32'h0000_000E);
    pulse_slot();
    check_context("mixed set");
    check("mixed set keeps the old OUT_DELAY", frame_set[32*29+:32], sb_context[29]);
    checks++;
    if (frame_set[32*0+:32] == 32'h0100_0200 && frame_set[32*29+:32] == 32'h0000_000E) begin
      $error("ctrl_regs: context holds N2 with A1");
      errors++;
    end
    commit_write(1'b1);
    pulse_slot();
    check_context("complete set after a second commit");

    // Shadow write and slot start in one cycle, commit pending: old set taken, pending cleared
    shadow_write(6, 32'h0004_0100);
    commit_write(1'b1);
    shadow_write(6, 32'h0008_0200, 4'hF, 1'b1);
    check_context("shadow write with slot start, commit pending");
    check("context FEAT_CFG", frame_set[32*6+:32], 32'h0004_0100);

    // Shadow write and slot start in one cycle, no commit: context unchanged
    shadow_write(7, 32'h0301_0040, 4'hF, 1'b1);
    check_context("shadow write with slot start, no commit");

    // COMMIT write and slot start in one cycle, PENDING clear: the write commits for the next slot
    commit_write(1'b1, 1'b1);
    check_context("commit with slot start, pending clear");
    pulse_slot();
    check_context("slot after commit with slot start");

    // COMMIT write and slot start in one cycle, PENDING set: taken now and set again
    shadow_write(14, 32'h0000_0123);
    commit_write(1'b1);
    commit_write(1'b1, 1'b1);
    check_context("commit with slot start, pending set");
    shadow_write(14, 32'h0000_0456);
    check_context("shadow write clears the second commit");
    pulse_slot();
    check_context("after second commit cleared");
  endtask

  task automatic test_queue();
    logic [31:0] value;
    logic [AMV_DESC_REC_W-1:0] expected[$];
    logic [AMV_DESC_REC_W-1:0] record;
    $display("ctrl_regs: descriptor queue");
    for (int index = 0; index < 4; index++) begin
      logic [31:0] in_lo = $urandom();
      logic [31:0] out_lo = $urandom();
      logic [31:0] in_stride = $urandom();
      logic [31:0] out_stride = $urandom();
      logic [7:0] in_hi = 8'($urandom());
      logic [7:0] out_hi = 8'($urandom());
      logic flush = index[0];
      write(AMV_REG_DESC_IN_LO, in_lo);
      write(AMV_REG_DESC_IN_HI, {24'hFFFFFF, in_hi});
      write(AMV_REG_DESC_IN_STRIDE, in_stride);
      write(AMV_REG_DESC_OUT_LO, out_lo);
      write(AMV_REG_DESC_OUT_HI, {24'd0, out_hi});
      write(AMV_REG_DESC_OUT_STRIDE, out_stride);
      read_check(AMV_REG_DESC_IN_HI, {24'd0, in_hi});
      write(AMV_REG_DESC_PUSH, {31'd0, flush});
      expected.push_back({flush, out_stride, out_hi, out_lo, in_stride, in_hi, in_lo});
      read(AMV_REG_DESC_STATUS, value);
      check("queue level", {29'd0, value[2:0]}, index + 1);
    end
    read_check(AMV_REG_STATUS, 32'h5);
    write(AMV_REG_DESC_PUSH, 32'h0, 1'b1);
    read(AMV_REG_DESC_STATUS, value);
    check("queue level after push into a full queue", {29'd0, value[2:0]}, 4);

    // Pop two, then push and pop in the same cycle
    for (int index = 0; index < 2; index++) begin
      record = expected.pop_front();
      check("queue head valid", {31'd0, desc_valid}, 32'd1);
      check("queue head low", desc_data[31:0], record[31:0]);
      checks++;
      if (desc_data !== record) begin
        $error("ctrl_regs: descriptor %0d is %h, expected %h", index, desc_data, record);
        errors++;
      end
      desc_pop <= 1'b1;
      @(posedge clk);
      desc_pop <= 1'b0;
      @(posedge clk);
      @(posedge clk);
    end
    write(AMV_REG_DESC_IN_LO, 32'h1111_0000);
    fork
      begin
        write(AMV_REG_DESC_PUSH, 32'h0);
      end
      begin
        @(posedge clk);
        desc_pop <= 1'b1;
        @(posedge clk);
        desc_pop <= 1'b0;
      end
    join
    void'(expected.pop_front());
    expected.push_back({1'b0, expected[0][143:40], 32'h1111_0000});
    read(AMV_REG_DESC_STATUS, value);
    check("queue level after push and pop", {29'd0, value[2:0]}, 2);
    check("queue head after push and pop", desc_data[31:0], expected[0][31:0]);
    repeat (2) begin
      desc_pop <= 1'b1;
      @(posedge clk);
      desc_pop <= 1'b0;
      @(posedge clk);
      @(posedge clk);
    end
    read(AMV_REG_DESC_STATUS, value);
    check("queue level when drained", {29'd0, value[2:0]}, 0);
    check("queue head valid when drained", {31'd0, desc_valid}, 0);
  endtask

  task automatic test_counters();
    logic [31:0] low;
    logic [31:0] high;
    logic [15:0] counter_addr[11] = '{AMV_REG_CNT_FRAMES_IN, AMV_REG_CNT_FRAMES_OUT,
                                      AMV_REG_CNT_TRUNCATED, AMV_REG_CNT_DEADLINE,
                                      AMV_REG_CNT_SOLVE_FAIL, AMV_REG_CNT_SCENE_CUT,
                                      AMV_REG_CNT_OUT_DISCARD, AMV_REG_CNT_UNDERRUN,
                                      AMV_REG_CNT_LATE, AMV_REG_CNT_EARLY, AMV_REG_CNT_OUT_WAIT};
    int expected[11];
    logic [15:0] sum_addr[5] = '{AMV_REG_SUM_EMITTED_LO, AMV_REG_SUM_RETIRED_LO, AMV_REG_SUM_LATE_LO,
                                 AMV_REG_SUM_EARLY_LO, AMV_REG_SUM_DISCARD_LO};
    $display("ctrl_regs: counters and weight sums");
    foreach (expected[index]) expected[index] = 0;
    for (int round = 0; round < 40; round++) begin
      logic [10:0] which = 11'($urandom());
      pulse_counters(which);
      foreach (expected[index]) expected[index] += which[index];
    end
    foreach (counter_addr[index]) read_check(counter_addr[index], expected[index]);
    read(AMV_REG_DESC_STATUS, low);
    check("DESC_STATUS done count", {24'd0, low[15:8]}, expected[1]);

    cnt_matches_value <= 32'd1234;
    cnt_matches_load <= 1'b1;
    cnt_solve_cycles_value <= 32'd5_500_000;
    cnt_solve_cycles_load <= 1'b1;
    @(posedge clk);
    cnt_matches_load <= 1'b0;
    cnt_solve_cycles_load <= 1'b0;
    cnt_matches_value <= 32'd99;
    @(posedge clk);
    read_check(AMV_REG_CNT_MATCHES, 32'd1234);
    read_check(AMV_REG_CNT_SOLVE_CYCLES, 32'd5_500_000);

    // The high word is the one latched by the low-word read
    foreach (sums[index]) sums[index] <= {16'h1000 + 16'(index), 32'hC000_0000 + 32'(index)};
    sums_load <= 1'b1;
    @(posedge clk);
    sums_load <= 1'b0;
    foreach (sums[index]) begin
      read(sum_addr[index], low);
      check("sum low word", low, 32'hC000_0000 + 32'(index));
      sums[index] <= {16'h2000, 32'h0};
      sums_load <= 1'b1;
      @(posedge clk);
      sums_load <= 1'b0;
      @(posedge clk);
      read(sum_addr[index] + 16'd4, high);
      check("sum high word", high, 32'h1000 + 32'(index));
    end
    read(AMV_REG_SUM_LATE_LO, low);
    read(AMV_REG_SUM_LATE_HI, high);
    check("sum high word after a new low read", high, 32'h2000);
  endtask

  // Core reset while an access waits, then accesses right after the reset
  task automatic test_reset();
    logic [31:0] rdata;
    logic err;
    $display("ctrl_regs: core reset in mid-access");
    write(AMV_REG_WDOG_BUDGET, 32'h0000_5555);
    shadow_write(2, 32'h1234_5678);
    commit_write(1'b1);
    for (int word = 0; word < 2; word++) begin
      write(AMV_REG_DESC_PUSH, 32'h0);
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= AMV_REG_WDOG_BUDGET;
    pwdata <= 32'hDEAD_BEEF;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      check("pready during reset", {31'd0, pready}, 32'd0);
    end
    rst_n <= 1'b1;
    model_reset();
    @(posedge clk);
    check("pready in the first cycle after reset", {31'd0, pready}, 32'd1);
    check("pslverr of the interrupted access", {31'd0, pslverr}, 32'd1);
    check("prdata of the interrupted access", prdata, 32'd0);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    check("pready after the interrupted access", {31'd0, pready}, 32'd0);
    read_check(AMV_REG_WDOG_BUDGET, 32'd0);
    read_check(AMV_REG_DESC_STATUS, 32'd0);
    read_check(AMV_REG_COMMIT, 32'd0);
    check_shadow_readback();
    check_context("after reset");

    // An access starting in the first cycle after the reset is served normally
    $display("ctrl_regs: access in the first cycle after a reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb(1'b1, AMV_REG_WDOG_BUDGET, 32'h0000_0777, 4'hF, rdata, err);
    check("pslverr of the first write", {31'd0, err}, 32'd0);
    read_check(AMV_REG_WDOG_BUDGET, 32'h0000_0777);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb(1'b0, AMV_REG_ID, 32'h0, 4'h0, rdata, err);
    check("first read after reset", rdata, AMV_ID_VALUE);
    check("pslverr of the first read", {31'd0, err}, 32'd0);
  endtask

  initial begin
    foreach (sums[index]) sums[index] = '0;
    sb_prog_writes = 0;
    process::self().srandom(1);
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_read_write();
    test_errors();
    test_program();
    test_irq();
    test_commit();
    test_queue();
    test_counters();
    test_reset();

    $display("ctrl_regs: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) $fatal(1, "ctrl_regs: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
