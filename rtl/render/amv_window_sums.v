// Window weight sums and drop counts
module amv_window_sums #(
    parameter integer TAKEN_COUNT = 16,
    parameter integer BANKS = 32,
    parameter integer WEIGHT_W = 16,
    parameter integer WSUM_W = 24,
    parameter integer SUM_W = 48,
    parameter integer COUNT_W = 32,
    parameter integer DONE_DELAY = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            frame_start,
    input  wire [TAKEN_COUNT*WEIGHT_W-1:0] taken_weights,
    input  wire [      BANKS*WEIGHT_W-1:0] late_weights,
    input  wire [      BANKS*WEIGHT_W-1:0] early_weights,
    input  wire [               BANKS-1:0] late_drops,
    input  wire [               BANKS-1:0] early_drops,
    input  wire [        BANKS*WSUM_W-1:0] sweep_weights,
    input  wire [            3*WSUM_W-1:0] retired_weights,
    input  wire                            frame_end,
    input  wire                            sweep_end,
    output wire [               SUM_W-1:0] win_sum_in,
    output wire [               SUM_W-1:0] win_sum_retired,
    output wire [               SUM_W-1:0] win_sum_late,
    output wire [               SUM_W-1:0] win_sum_early,
    output wire [               SUM_W-1:0] win_sum_discard,
    output wire [             COUNT_W-1:0] win_count_late,
    output wire [             COUNT_W-1:0] win_count_early,
    output reg                             win_frame_done,
    output reg                             win_discard_done
);

  // Widths of one cycle's total, with room for every input at its largest
  localparam integer TAKEN_W = WEIGHT_W + 4;
  localparam integer DROP_W = WEIGHT_W + 6;
  localparam integer DROP_COUNT_W = 6;
  localparam integer SWEEP_W = WSUM_W + 5;
  localparam integer RETIRED_W = WSUM_W + 2;

  wire [     TAKEN_W-1:0] taken_total;
  wire [      DROP_W-1:0] late_total;
  wire [      DROP_W-1:0] early_total;
  wire [DROP_COUNT_W-1:0] late_count;
  wire [DROP_COUNT_W-1:0] early_count;
  wire [     SWEEP_W-1:0] sweep_total;
  wire [   RETIRED_W-1:0] retired_total;
  reg  [  DONE_DELAY-1:0] frame_done_delay;
  reg  [  DONE_DELAY-1:0] discard_done_delay;

  // Add each event's inputs in a tree of pairs
  amv_window_adder #(
      .COUNT(TAKEN_COUNT),
      .IN_W (WEIGHT_W),
      .OUT_W(TAKEN_W)
  ) u_taken_adder (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(taken_weights),
      .sum    (taken_total)
  );

  amv_window_adder #(
      .COUNT(BANKS),
      .IN_W (WEIGHT_W),
      .OUT_W(DROP_W)
  ) u_late_adder (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(late_weights),
      .sum    (late_total)
  );

  amv_window_adder #(
      .COUNT(BANKS),
      .IN_W (WEIGHT_W),
      .OUT_W(DROP_W)
  ) u_early_adder (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(early_weights),
      .sum    (early_total)
  );

  amv_window_adder #(
      .COUNT(BANKS),
      .IN_W (1),
      .OUT_W(DROP_COUNT_W)
  ) u_late_counter (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(late_drops),
      .sum    (late_count)
  );

  amv_window_adder #(
      .COUNT(BANKS),
      .IN_W (1),
      .OUT_W(DROP_COUNT_W)
  ) u_early_counter (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(early_drops),
      .sum    (early_count)
  );

  amv_window_adder #(
      .COUNT(BANKS),
      .IN_W (WSUM_W),
      .OUT_W(SWEEP_W)
  ) u_sweep_adder (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(sweep_weights),
      .sum    (sweep_total)
  );

  amv_window_adder #(
      .COUNT(3),
      .IN_W (WSUM_W),
      .OUT_W(RETIRED_W)
  ) u_retired_adder (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(retired_weights),
      .sum    (retired_total)
  );

  // Accumulate over the frame
  amv_window_sum #(
      .IN_W (TAKEN_W),
      .SUM_W(SUM_W)
  ) u_sum_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(taken_total),
      .sum    (win_sum_in)
  );

  amv_window_sum #(
      .IN_W (RETIRED_W),
      .SUM_W(SUM_W)
  ) u_sum_retired (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(retired_total),
      .sum    (win_sum_retired)
  );

  amv_window_sum #(
      .IN_W (DROP_W),
      .SUM_W(SUM_W)
  ) u_sum_late (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(late_total),
      .sum    (win_sum_late)
  );

  amv_window_sum #(
      .IN_W (DROP_W),
      .SUM_W(SUM_W)
  ) u_sum_early (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(early_total),
      .sum    (win_sum_early)
  );

  amv_window_sum #(
      .IN_W (SWEEP_W),
      .SUM_W(SUM_W)
  ) u_sum_discard (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(sweep_total),
      .sum    (win_sum_discard)
  );

  amv_window_sum #(
      .IN_W (DROP_COUNT_W),
      .SUM_W(COUNT_W)
  ) u_count_late (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(late_count),
      .sum    (win_count_late)
  );

  amv_window_sum #(
      .IN_W (DROP_COUNT_W),
      .SUM_W(COUNT_W)
  ) u_count_early (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (frame_start),
      .in_data(early_count),
      .sum    (win_count_early)
  );

  // Delay the end pulses until the sums are complete
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_delay <= {DONE_DELAY{1'b0}};
      discard_done_delay <= {DONE_DELAY{1'b0}};
      win_frame_done <= 1'b0;
      win_discard_done <= 1'b0;
    end else begin
      frame_done_delay <= {frame_done_delay[DONE_DELAY-2:0], frame_end};
      discard_done_delay <= {discard_done_delay[DONE_DELAY-2:0], sweep_end};
      win_frame_done <= frame_done_delay[DONE_DELAY-1];
      win_discard_done <= discard_done_delay[DONE_DELAY-1];
    end
  end

endmodule
