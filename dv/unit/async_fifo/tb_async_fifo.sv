// Asynchronous FIFO unit test

`timescale 1ns / 1ps

module tb_async_fifo;

  localparam int WIDTH = 32;
  localparam int ADDR_W = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [WIDTH-1:0] data;
    bit               droppable;
  } entry_t;

  logic                wr_clk = 1'b0;
  logic                rd_clk = 1'b0;
  logic                wr_rst_n = 1'b1;
  logic                rd_rst_n = 1'b1;
  logic                wr_valid;
  logic                wr_ready;
  logic    [WIDTH-1:0] wr_data;
  logic                rd_valid;
  logic                rd_ready;
  logic    [WIDTH-1:0] rd_data;

  realtime             wr_half = 0.8335;
  realtime             rd_half = 0.842;
  int                  push_pct = 0;
  int                  pop_pct = 0;
  logic    [WIDTH-1:0] next_word = 1;
  entry_t              model               [$];
  int                  rd_reset_window = 0;
  int                  errors = 0;
  int                  accepted = 0;
  int                  delivered = 0;
  int                  dropped = 0;
  int                  cycles = 0;

  always #(wr_half) wr_clk = ~wr_clk;
  always #(rd_half) rd_clk = ~rd_clk;

  amv_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // Stop a hung run
  always @(posedge rd_clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  // Write numbered words, each held until taken
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
      wr_data  <= '0;
    end else if (!wr_valid || wr_ready) begin
      if ($urandom_range(99) < push_pct) begin
        wr_valid  <= 1'b1;
        wr_data   <= next_word;
        next_word <= next_word + 1'b1;
      end else begin
        wr_valid <= 1'b0;
      end
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ready <= 1'b0;
    end else begin
      rd_ready <= ($urandom_range(99) < pop_pct);
    end
  end

  // Record accepted words. Words taken after a read reset asserts, until its request has crossed
  // (three read and three write edges), go down with the FIFO contents.
  always @(posedge wr_clk) begin
    if (wr_rst_n) begin
      if (wr_valid && wr_ready) begin
        model.push_back('{data: wr_data, droppable: rd_reset_window > 0});
        accepted++;
      end
      if (rd_reset_window > 0) rd_reset_window--;
    end
  end

  // Match delivered words in order; only droppable words may be skipped
  always @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      while (model.size() > 0 && model[0].droppable && model[0].data != rd_data) begin
        void'(model.pop_front());
        dropped++;
      end
      if (model.size() == 0) begin
        errors++;
        $display("read %h with nothing expected", rd_data);
      end else if (model[0].data != rd_data) begin
        errors++;
        $display("read %h, expected %h", rd_data, model[0].data);
        void'(model.pop_front());
      end else begin
        void'(model.pop_front());
        delivered++;
      end
    end
  end

  function automatic void mark_droppable();
    foreach (model[i]) model[i].droppable = 1;
  endfunction

  task automatic traffic(int push, int pop, int wr_cycles);
    push_pct = push;
    pop_pct  = pop;
    repeat (wr_cycles) @(posedge wr_clk);
  endtask

  // Assert a reset between edges, release it on the side's own clock, and
  // offer a word on the first edge after release
  task automatic reset_write_side(int hold_cycles);
    int ready_wait;
    $display("  write reset in mid-traffic at %0t", $realtime);
    push_pct = 100;
    @(posedge wr_clk);
    #(wr_half * 0.7);
    wr_rst_n = 1'b0;
    mark_droppable();
    repeat (hold_cycles) @(posedge wr_clk);
    #(wr_half * 0.3) wr_rst_n = 1'b1;
    ready_wait = 0;
    @(posedge wr_clk);
    while (!(wr_valid && wr_ready)) begin
      @(posedge wr_clk);
      ready_wait++;
    end
    $display("  first write taken %0d cycles after the release", ready_wait + 1);
  endtask

  task automatic reset_read_side(int hold_cycles);
    $display("  read reset in mid-traffic at %0t", $realtime);
    pop_pct = 100;
    @(posedge rd_clk);
    #(rd_half * 0.4);
    rd_rst_n = 1'b0;
    mark_droppable();
    rd_reset_window = 4 + int'($ceil(3.0 * rd_half / wr_half));
    repeat (hold_cycles) @(posedge rd_clk);
    #(rd_half * 0.3) rd_rst_n = 1'b1;
  endtask

  // Fill the FIFO from a read pointer of 3 and reset the read side, so that a read pointer
  // that fell to zero on the write side would show more than DEPTH words there
  task automatic reset_read_side_full();
    int unsigned skip;
    $display("  read reset with the FIFO full at %0t", $realtime);
    drain();

    // Pass words until the read pointer is 3
    skip = (3 + (2 << ADDR_W) - int'(u_dut.rd_bin)) % (2 << ADDR_W);
    push_pct = 100;
    pop_pct = 100;
    while (skip != 0) begin
      @(posedge rd_clk);
      if (rd_valid && rd_ready) skip--;
    end
    push_pct = 0;
    repeat (10) @(posedge wr_clk);
    repeat (10) @(posedge rd_clk);

    // Fill and reset
    pop_pct  = 0;
    push_pct = 100;
    repeat (8) @(posedge rd_clk);
    while (wr_ready) @(posedge wr_clk);
    repeat (4) @(posedge wr_clk);
    reset_read_side(3);
  endtask

  task automatic reset_both(int hold_cycles);
    $display("  overlapping resets at %0t", $realtime);
    fork
      reset_write_side(hold_cycles);
      begin
        repeat (2) @(posedge wr_clk);
        reset_read_side(hold_cycles + 3);
      end
    join
  endtask

  // Empty the FIFO; every word that may not be dropped must have arrived
  task automatic drain();
    int leftover;
    push_pct = 0;
    pop_pct  = 100;
    repeat (60) @(posedge wr_clk);
    repeat (60) @(posedge rd_clk);
    leftover = 0;
    foreach (model[i]) if (!model[i].droppable) leftover++;
    if (leftover != 0) begin
      errors++;
      $display("  %0d accepted words never delivered", leftover);
    end
    dropped += model.size() - leftover;
    model.delete();
  endtask

  task automatic run_ratio(realtime wr_period, realtime rd_period);
    wr_half = wr_period / 2.0;
    rd_half = rd_period / 2.0;
    $display("clocks: write %0.3f ns, read %0.3f ns", wr_period, rd_period);
    traffic(80, 80, 1500);
    reset_write_side(4);
    traffic(90, 70, 1500);
    reset_read_side(4);
    traffic(70, 90, 1500);
    reset_write_side(1);
    traffic(100, 100, 500);
    reset_read_side(1);
    traffic(100, 30, 800);
    reset_both(3);
    traffic(60, 60, 1500);
    reset_read_side_full();
    traffic(80, 80, 1500);
    drain();
    $display("  accepted %0d, delivered %0d, dropped at resets %0d, mismatches %0d", accepted,
             delivered, dropped, errors);
  endtask

  initial begin
    $display("async FIFO test starts");
    #0.1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #5;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    run_ratio(1.667, 1.684);
    run_ratio(1.684, 1.667);
    run_ratio(1.0, 3.7);
    run_ratio(4.1, 1.3);
    run_ratio(2.3, 2.3);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d mismatches", errors);
    if (delivered < 10000) $fatal(1, "TEST FAILED: only %0d words delivered", delivered);
    $display("TEST PASSED");
    $finish;
  end

  // Assertions held off up to the first clock edges, as the last process so that the
  // processes above keep their random seeds
  `include "dv/amv_first_edge_hold.svh"
  `AMV_FIRST_EDGE_HOLD(wr_clk, rd_clk,)

endmodule
