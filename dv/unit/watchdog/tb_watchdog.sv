// Watchdog testbench
module tb_watchdog;

  `include "amv_regs.vh"

  localparam int NEVER = 1 << 30;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Fall at time zero, behind the design's processes, so that its asynchronous resets act on
  // the random start state
  initial #0 rst_n = 1'b0;

  logic [31:0] wdog_budget = '0;
  logic solve_start = 1'b0;
  logic solve_done = 1'b0;
  logic solve_next_ready = 1'b0;
  logic solve_abort_ack = 1'b0;
  logic solve_abort_req;
  logic solve_aborted;
  logic cnt_deadline_inc;
  logic [AMV_IRQ_W-1:0] wdog_event;

  int errors = 0;
  int checks = 0;
  int deadlines = 0;
  int deadline_count = 0;

  always #5 clk = ~clk;

  amv_watchdog dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .wdog_budget     (wdog_budget),
      .solve_start     (solve_start),
      .solve_done      (solve_done),
      .solve_next_ready(solve_next_ready),
      .solve_abort_req (solve_abort_req),
      .solve_abort_ack (solve_abort_ack),
      .solve_aborted   (solve_aborted),
      .cnt_deadline_inc(cnt_deadline_inc),
      .wdog_event      (wdog_event)
  );

  always @(posedge clk) begin
    if (rst_n && cnt_deadline_inc) deadline_count++;
    if (rst_n && (wdog_event !== (cnt_deadline_inc ? 10'h004 : 10'h000))) begin
      $error("watchdog: event vector %h with counter pulse %b", wdog_event, cnt_deadline_inc);
      errors++;
    end
  end

  // Stop a hung run
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: watchdog expired");
  end

  task automatic check(input string what, input int got, input int want);
    checks++;
    if (got != want) begin
      $error("watchdog: %s is %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // One solve. Cycle 0 holds the start pulse. The solve finishes in cycle done_at unless it
  // has acknowledged an abort, which it does drain cycles after it first sees the request.
  task automatic run_solve(input int budget, input int done_at, input int ready_at, input int drain,
                           input string name);
    int abort_at;
    int request_seen;
    int aborted_seen;
    int aborted_pulses;
    int ack_at;
    int cycle;
    int finish_cycle;
    bit finished;

    abort_at = NEVER;
    if (budget != 0) abort_at = budget;
    if (ready_at != NEVER && ready_at + 1 < abort_at) abort_at = ready_at + 1;

    request_seen = NEVER;
    aborted_seen = NEVER;
    aborted_pulses = 0;
    ack_at = NEVER;
    finished = 1'b0;
    finish_cycle = NEVER;
    wdog_budget <= budget;
    solve_start <= 1'b1;
    cycle = 0;
    while (!finished || cycle <= finish_cycle + 2) begin
      if (!finished && request_seen != NEVER && ack_at == NEVER) ack_at = request_seen + drain;
      solve_done <= !finished && (cycle == done_at) && (cycle <= ack_at);
      solve_abort_ack <= !finished && (cycle == ack_at) && (cycle != done_at);
      solve_next_ready <= !finished && (cycle >= ready_at);
      @(posedge clk);
      solve_start <= 1'b0;
      if (cycle == 1) wdog_budget <= $urandom_range(1, 3);
      if (solve_abort_req && request_seen == NEVER) request_seen = cycle;
      if (solve_aborted) begin
        aborted_pulses++;
        aborted_seen = cycle;
      end
      if (!finished && (solve_done || solve_abort_ack)) begin
        finished = 1'b1;
        finish_cycle = cycle;
      end
      cycle++;
      if (cycle > 100000) $fatal(1, "watchdog: %s never ended", name);
    end
    solve_done <= 1'b0;
    solve_abort_ack <= 1'b0;
    solve_next_ready <= 1'b0;
    @(posedge clk);

    // Expected outcome from the deadline rule
    if (done_at < abort_at) begin
      check({name, ": request cycle"}, request_seen, NEVER);
      check({name, ": aborted pulses"}, aborted_pulses, 0);
    end else begin
      check({name, ": request cycle"}, request_seen, abort_at);
      if (done_at > abort_at + drain) begin
        check({name, ": aborted pulses"}, aborted_pulses, 1);
        check({name, ": aborted cycle"}, aborted_seen, abort_at + drain + 1);
        deadlines++;
      end else begin
        check({name, ": aborted pulses"}, aborted_pulses, 0);
      end
    end
    check({name, ": request released"}, solve_abort_req, 0);
  endtask

  initial begin
    int budget;
    int done_at;
    int ready_at;
    int drain;

    process::self().srandom(1);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("watchdog: directed cases");
    run_solve(0, 500, NEVER, 4, "no budget");
    run_solve(100, 99, NEVER, 4, "done one cycle before the budget");
    run_solve(100, 100, NEVER, 4, "done in the budget cycle");
    run_solve(100, 400, NEVER, 7, "budget abort");
    run_solve(1, 400, NEVER, 1, "budget of one cycle");
    run_solve(2, 400, NEVER, 1, "budget of two cycles");
    run_solve(0, 400, 50, 9, "next solve ready");
    run_solve(300, 400, 50, 9, "next solve ready before the budget");
    run_solve(30, 400, 50, 9, "budget before next solve ready");
    run_solve(100, 105, NEVER, 5, "done while the abort drains");
    run_solve(100, 106, NEVER, 5, "done after the ack");
    check("deadline counter pulses", deadline_count, deadlines);

    $display("watchdog: random cases");
    for (int round = 0; round < 300; round++) begin
      budget = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 200);
      done_at = $urandom_range(1, 300);
      ready_at = ($urandom_range(0, 2) == 0) ? NEVER : $urandom_range(0, 250);
      drain = $urandom_range(1, 20);
      run_solve(budget, done_at, ready_at, drain, $sformatf("random %0d", round));
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    check("deadline counter pulses", deadline_count, deadlines);

    // Core reset while an abort waits for its drain
    $display("watchdog: core reset during an abort");
    wdog_budget <= 32'd10;
    solve_start <= 1'b1;
    @(posedge clk);
    solve_start <= 1'b0;
    repeat (15) @(posedge clk);
    check("request before the reset", solve_abort_req, 1);
    @(negedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    check("request in reset", solve_abort_req, 0);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    run_solve(5, 100, NEVER, 3, "first solve after the reset");
    check("deadline counter pulses", deadline_count, deadlines);

    $display("watchdog: %0d checks, %0d deadlines, %0d mismatches", checks, deadlines, errors);
    if (errors != 0) $fatal(1, "watchdog: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
