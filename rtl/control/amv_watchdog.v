// Solve deadline watchdog
module amv_watchdog (
    clk,
    rst_n,
    wdog_budget,
    solve_start,
    solve_done,
    solve_next_ready,
    solve_abort_req,
    solve_abort_ack,
    solve_aborted,
    cnt_deadline_inc,
    wdog_event
);

  `include "amv_regs.vh"

  localparam integer BUDGET_W = AMV_WDOG_BUDGET_W;

  input wire clk;
  input wire rst_n;
  input wire [BUDGET_W-1:0] wdog_budget;

  // Solve stage
  input wire solve_start;
  input wire solve_done;
  input wire solve_next_ready;
  output reg solve_abort_req;
  input wire solve_abort_ack;

  // Outcome
  output reg solve_aborted;
  output wire cnt_deadline_inc;
  output wire [AMV_IRQ_W-1:0] wdog_event;

  reg running_q;
  reg budget_on_q;
  reg [BUDGET_W-1:0] remaining_q;

  wire budget_expired;
  wire deadline;
  wire drained;

  // Budget countdown, remaining cycles until the abort request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_on_q <= 1'b0;
      remaining_q <= {BUDGET_W{1'b0}};
    end else if (solve_start) begin
      budget_on_q <= (wdog_budget != {BUDGET_W{1'b0}});
      remaining_q <= wdog_budget - 1'b1;
    end else if (running_q && budget_on_q && !solve_abort_req) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // A budget of one cycle expires on the start itself
  assign budget_expired = solve_start ? (wdog_budget == {{(BUDGET_W - 1) {1'b0}}, 1'b1}) :
                          (running_q & budget_on_q & (remaining_q == {{(BUDGET_W - 1) {1'b0}}, 1'b1}));
  assign deadline = budget_expired | ((running_q | solve_start) & solve_next_ready);
  assign drained = solve_abort_req & solve_abort_ack & ~solve_done;

  // Abort request, held until the solve drains or finishes first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      solve_abort_req <= 1'b0;
      solve_aborted <= 1'b0;
    end else begin
      solve_aborted <= drained;
      if (solve_start) begin
        running_q <= 1'b1;
      end else if (solve_done || drained) begin
        running_q <= 1'b0;
      end
      if (solve_done || drained) begin
        solve_abort_req <= 1'b0;
      end else if (deadline) begin
        solve_abort_req <= 1'b1;
      end
    end
  end

  assign cnt_deadline_inc = solve_aborted;
  assign wdog_event = solve_aborted ? (1 << AMV_IRQ_DEADLINE_BIT) : {AMV_IRQ_W{1'b0}};

endmodule
