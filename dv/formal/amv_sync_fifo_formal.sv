// Synchronous FIFO proof harness
module amv_sync_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready
);

  localparam int WIDTH = 4;
`ifdef DEPTH4
  localparam int DEPTH = 4;
  localparam int ADDR_W = 2;
`else
  localparam int DEPTH = 2;
  localparam int ADDR_W = 1;
`endif
  localparam int HIDE_MAX = 2;
`ifdef LATE_POP
  localparam int LATE_POP = 1;
`else
  localparam int LATE_POP = 0;
`endif

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [ADDR_W:0] level;

  amv_sync_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .LATE_POP(LATE_POP)
  ) dut (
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

  // Start in reset, then run
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_RESET_ONCE

  // Reference queue, oldest first, and the cycles its oldest word has waited unshown
  logic [WIDTH-1:0] model[DEPTH];
  logic [ADDR_W:0] model_count;
  logic [ADDR_W:0] model_next_count;
  logic room;
  logic [1:0] hidden;
  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign model_next_count = model_count + push - pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
      room <= 1'b0;
      hidden <= '0;
    end else begin
      model_count <= model_next_count;
      room <= model_next_count != DEPTH;
      hidden <= (model_count != 0 && !out_valid) ? hidden + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (push && index == model_count - pop) model[index] <= in_data;
      else if (pop && index < DEPTH - 1) model[index] <= model[index+1];
    end
  end

  // Properties: the FIFO behaves as its model in amv_sync_fifo_model.sv allows
  logic past_hold;
  always_ff @(posedge clk) past_hold <= rst_n && out_valid && !out_ready;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_ready : assert (in_ready == room);
      p_level : assert (level == model_count);
      p_shown : assert (!out_valid || (model_count != 0 && out_data == model[0]));
      p_kept : assert (!past_hold || out_valid);
      p_prompt : assert (model_count == 0 || out_valid || hidden < HIDE_MAX);
    end
  end

endmodule
