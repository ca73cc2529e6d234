// Synchronous FIFO unit test

`timescale 1ns / 1ps

module sync_fifo_lane #(
    parameter int WIDTH    = 16,
    parameter int DEPTH    = 6,
    parameter int ADDR_W   = 3,
    parameter int LATE_POP = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   push_pct,
    input  int   pop_pct,
    output int   errors,
    output int   delivered
);

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [ ADDR_W:0] level;
  logic [WIDTH-1:0] next_word;
  logic [WIDTH-1:0] model     [$];
  logic [WIDTH-1:0] expected;
  logic             started;

  amv_sync_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .LATE_POP(LATE_POP)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  // Drive words in sequence, each held until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      in_data   <= '0;
      out_ready <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        if ($urandom_range(99) < push_pct) begin
          in_valid  <= 1'b1;
          in_data   <= next_word;
          next_word <= next_word + 1'b1;
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready <= ($urandom_range(99) < pop_pct);
    end
  end

  // Compare against a queue model
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      started = 1'b0;
    end else begin
      if (level != model.size()) begin
        errors++;
        $display("%m: level %0d, model holds %0d", level, model.size());
      end
      // Ready stays low for the first cycle after reset
      if (in_ready != (started && model.size() < DEPTH)) begin
        errors++;
        $display("%m: in_ready %0b with %0d words held", in_ready, model.size());
      end
      started = 1'b1;
      if (out_valid != (model.size() > 0)) begin
        errors++;
        $display("%m: out_valid %0b with %0d words held", out_valid, model.size());
      end
      if (out_valid && out_ready) begin
        expected = model.pop_front();
        delivered++;
        if (out_data !== expected) begin
          errors++;
          $display("%m: read %h, expected %h", out_data, expected);
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

  initial begin
    errors = 0;
    delivered = 0;
    next_word = '0;
  end

endmodule

module tb_sync_fifo;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  int push_pct = 0;
  int pop_pct = 0;
  int cycles = 0;
  int errors_small;
  int errors_odd;
  int errors_wide;
  int errors_late_small;
  int errors_late_odd;
  int errors_late_wide;
  int delivered_small;
  int delivered_odd;
  int delivered_wide;
  int delivered_late_small;
  int delivered_late_odd;
  int delivered_late_wide;
  int delivered_late_before;
  int delivered_before;
  int errors_top = 0;

  always #1 clk = ~clk;

  sync_fifo_lane #(
      .WIDTH (8),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_small),
      .delivered(delivered_small)
  );

  sync_fifo_lane #(
      .WIDTH (16),
      .DEPTH (6),
      .ADDR_W(3)
  ) u_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_odd),
      .delivered(delivered_odd)
  );

  sync_fifo_lane #(
      .WIDTH (32),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_wide),
      .delivered(delivered_wide)
  );

  // The same shapes with the RAM enables formed from registers alone
  sync_fifo_lane #(
      .WIDTH   (8),
      .DEPTH   (2),
      .ADDR_W  (1),
      .LATE_POP(1)
  ) u_late_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_late_small),
      .delivered(delivered_late_small)
  );

  sync_fifo_lane #(
      .WIDTH   (16),
      .DEPTH   (6),
      .ADDR_W  (3),
      .LATE_POP(1)
  ) u_late_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_late_odd),
      .delivered(delivered_late_odd)
  );

  sync_fifo_lane #(
      .WIDTH   (32),
      .DEPTH   (16),
      .ADDR_W  (4),
      .LATE_POP(1)
  ) u_late_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_pct (push_pct),
      .pop_pct  (pop_pct),
      .errors   (errors_late_wide),
      .delivered(delivered_late_wide)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  task automatic run_phase(string name, int push, int pop, int length);
    $display("phase %s: push %0d%%, pop %0d%%, %0d cycles", name, push, pop, length);
    push_pct = push;
    pop_pct  = pop;
    repeat (length) @(posedge clk);
  endtask

  // Reset between edges, in mid-traffic, then offer a word on the first edge after release
  task automatic reset_in_traffic(int hold_cycles);
    $display("reset in mid-traffic for %0d cycles", hold_cycles);
    push_pct = 100;
    pop_pct  = 50;
    @(posedge clk);
    #0.3 rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    $display("sync FIFO test starts");
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    run_phase("fill", 100, 0, 40);
    run_phase("drain", 0, 100, 40);
    run_phase("stream", 100, 100, 400);
    run_phase("writer faster", 90, 40, 2000);
    run_phase("reader faster", 40, 90, 2000);
    run_phase("balanced", 50, 50, 4000);
    reset_in_traffic(3);
    run_phase("after reset", 100, 60, 1000);
    run_phase("fill again", 100, 0, 40);
    reset_in_traffic(1);
    delivered_before = delivered_wide;
    delivered_late_before = delivered_late_wide;
    run_phase("first cycles after reset", 100, 100, 50);
    if (delivered_wide - delivered_before < 45) begin
      errors_top++;
      $display("throughput after reset: %0d words in 50 cycles", delivered_wide - delivered_before);
    end
    if (delivered_late_wide - delivered_late_before < 45) begin
      errors_top++;
      $display("late-pop throughput after reset: %0d words in 50 cycles",
               delivered_late_wide - delivered_late_before);
    end
    run_phase("random", 70, 70, 8000);
    run_phase("drain", 0, 100, 40);

    $display("delivered %0d, %0d and %0d words", delivered_small, delivered_odd, delivered_wide);
    $display("mismatches %0d, %0d and %0d", errors_small, errors_odd, errors_wide);
    $display("late pop: delivered %0d, %0d and %0d words", delivered_late_small,
             delivered_late_odd, delivered_late_wide);
    $display("late pop: mismatches %0d, %0d and %0d", errors_late_small, errors_late_odd,
             errors_late_wide);
    if (errors_small + errors_odd + errors_wide + errors_top != 0) $fatal(1, "TEST FAILED");
    if (errors_late_small + errors_late_odd + errors_late_wide != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
