// Register header testbench
`include "regs_offsets.svh"

module tb_regs_header;

  `include "amv_regs.vh"
  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_if.vh"

  typedef struct {
    string name;
    logic [15:0] offset;
    string access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_entry_t;

  reg_entry_t reg_table[`AMV_H_REG_COUNT];

  `include "regs_table.svh"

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
  logic [AMV_IRQ_W-1:0] irq_event = '0;
  logic prog_wr_en;
  logic [AMV_PROG_ADDR_W-1:0] prog_wr_addr;
  logic [AMV_INSTR_W-1:0] prog_wr_data;
  logic desc_valid;
  logic [AMV_DESC_REC_W-1:0] desc_data;

  int errors = 0;
  int checks = 0;
  int prog_writes = 0;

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
      .ctrl_enable           (),
      .ctrl_stop             (),
      .scratch_base          (),
      .wdog_budget           (),
      .slot_start            (1'b0),
      .frame_set             (),
      .desc_valid            (desc_valid),
      .desc_pop              (1'b0),
      .desc_data             (desc_data),
      .prog_wr_en            (prog_wr_en),
      .prog_wr_addr          (prog_wr_addr),
      .prog_wr_data          (prog_wr_data),
      .sched_idle            (1'b1),
      .sched_busy            (1'b0),
      .sched_warp_valid      (1'b0),
      .irq_event             (irq_event),
      .axi_err_client        (4'd0),
      .axi_err_write         (1'b0),
      .axi_err_resp          (2'd0),
      .axi_illegal_info      (8'd0),
      .config_error_code     (8'd0),
      .cnt_frames_in_inc     (1'b0),
      .cnt_frames_out_inc    (1'b0),
      .cnt_truncated_inc     (1'b0),
      .cnt_deadline_inc      (1'b0),
      .cnt_solve_fail_inc    (1'b0),
      .cnt_scene_cut_inc     (1'b0),
      .cnt_out_discard_inc   (1'b0),
      .cnt_underrun_inc      (1'b0),
      .cnt_out_wait_inc      (1'b0),
      .cnt_late_inc          (1'b0),
      .cnt_early_inc         (1'b0),
      .cnt_matches_load      (1'b0),
      .cnt_matches_value     (32'd0),
      .cnt_solve_cycles_load (1'b0),
      .cnt_solve_cycles_value(32'd0),
      .sums_load             (1'b0),
      .sum_emitted           (48'd0),
      .sum_retired           (48'd0),
      .sum_late              (48'd0),
      .sum_early             (48'd0),
      .sum_discard           (48'd0)
  );

  always @(posedge clk) begin
    if (prog_wr_en) prog_writes++;
  end

  // Stop a hung run
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "regs_header: watchdog expired");
  end

  // One APB transfer with its wait state checked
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
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 20) $fatal(1, "regs_header: no pready at 0x%04h", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;

    // Leave one idle cycle, so that no two assignments to psel meet in one time step
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    if (waits != 2) begin
      $error("regs_header: %0d access cycles at 0x%04h, expected 2", waits, addr);
      errors++;
    end
  endtask

  task automatic expect_read(input string what, input logic [15:0] addr, input logic [31:0] value,
                             input logic err_expected);
    logic [31:0] data;
    logic err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    checks++;
    if (data !== value || err !== err_expected) begin
      $error("regs_header: %s read 0x%04h gave 0x%08h err %b, expected 0x%08h err %b", what, addr,
             data, err, value, err_expected);
      errors++;
    end
  endtask

  task automatic expect_write(input string what, input logic [15:0] addr, input logic [31:0] value,
                              input logic err_expected);
    logic [31:0] data;
    logic err;
    apb(1'b1, addr, value, 4'hF, data, err);
    checks++;
    if (err !== err_expected) begin
      $error("regs_header: %s write 0x%04h gave err %b, expected %b", what, addr, err, err_expected);
      errors++;
    end
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, 32'd0, 4'h0, value, err);
  endtask

  logic [15:0] holes[] = '{16'h002C, 16'h003C, 16'h0060, 16'h00FC, 16'h017C, 16'h01FC, 16'h022C,
                           16'h023C, 16'h0270, 16'h0FFC, 16'h1800, 16'hFFFC};

  initial begin
    logic [31:0] old_value;
    string name;
    logic [15:0] addr;
    logic [31:0] mask;
    
    int start_writes;

    load_table();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Check reset values
    $display("regs_header: reset values of %0d registers", `AMV_H_REG_COUNT);
    foreach (reg_table[index]) begin
      if (reg_table[index].access == "WO") begin
        expect_read({reg_table[index].name, " (write-only)"}, reg_table[index].offset, 32'd0, 1'b1);
      end else begin
        expect_read(reg_table[index].name, reg_table[index].offset, reg_table[index].reset, 1'b0);
      end
    end

    // Check access types
    $display("regs_header: access types");
    foreach (reg_table[index]) begin
      name = reg_table[index].name;
      addr = reg_table[index].offset;
      mask = reg_table[index].mask;
      case (reg_table[index].access)
        "RW", "SH", "RW*": begin
          expect_write(name, addr, 32'hFFFF_FFFF, 1'b0);
          expect_read(name, addr, mask, 1'b0);
          expect_write(name, addr, 32'h0000_0000, 1'b0);
          expect_read(name, addr, 32'd0, 1'b0);
          if (reg_table[index].access == "RW*") begin
            expect_write("CTRL", `AMV_H_CTRL, 32'h1, 1'b0);
            expect_write({name, " while enabled"}, addr, 32'hFFFF_FFFF, 1'b1);
            expect_read({name, " while enabled"}, addr, 32'd0, 1'b0);
            expect_write("CTRL", `AMV_H_CTRL, 32'h0, 1'b0);
          end
          expect_write(name, addr, reg_table[index].reset, 1'b0);
        end
        "RO": begin
          read_value(addr, old_value);
          expect_write(name, addr, 32'hFFFF_FFFF, 1'b1);
          expect_read(name, addr, old_value, 1'b0);
        end
        "W1C": begin
          expect_write(name, addr, 32'hFFFF_FFFF, 1'b0);
          expect_read(name, addr, 32'd0, 1'b0);
          irq_event <= '1;
          @(posedge clk);
          irq_event <= '0;
          @(posedge clk);
          expect_read({name, " after events"}, addr, mask, 1'b0);
          expect_write(name, addr, 32'hFFFF_FFFF, 1'b0);
          expect_read({name, " after clear"}, addr, 32'd0, 1'b0);
        end
        "WO": begin
          expect_write(name, addr, 32'd0, 1'b0);
        end
        default: begin
          $error("regs_header: %s has unknown access type %s", name, reg_table[index].access);
          errors++;
        end
      endcase
    end
    expect_read("DESC_STATUS after one push", `AMV_H_DESC_STATUS, 32'd1, 1'b0);

    // Check the program window
    $display("regs_header: program window");
    start_writes = prog_writes;
    expect_write("program low word", `AMV_H_PROG_BASE, 32'h1234_5678, 1'b0);
    expect_write("program high word", `AMV_H_PROG_BASE + 16'd4, 32'h9ABC_DEF0, 1'b0);
    expect_write("program last word", `AMV_H_PROG_LAST, 32'h0, 1'b0);
    expect_read("program window", `AMV_H_PROG_BASE, 32'd0, 1'b1);
    expect_write("CTRL", `AMV_H_CTRL, 32'h1, 1'b0);
    expect_write("program while enabled", `AMV_H_PROG_BASE + 16'd4, 32'h0, 1'b1);
    expect_write("CTRL", `AMV_H_CTRL, 32'h0, 1'b0);
    checks++;
    if (prog_writes - start_writes != 2) begin
      $error("regs_header: %0d program RAM writes, expected 2", prog_writes - start_writes);
      errors++;
    end

    // Check unmapped addresses
    $display("regs_header: %0d unmapped addresses", holes.size());
    foreach (holes[index]) begin
      expect_read("unmapped", holes[index], 32'd0, 1'b1);
      expect_write("unmapped", holes[index], 32'hFFFF_FFFF, 1'b1);
    end

    $display("regs_header: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) $fatal(1, "regs_header: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
