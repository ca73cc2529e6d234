// Window bank queue proof harness
module amv_window_queue_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] push,
    input logic [15:0] push_data,
    input logic        pop
);

  localparam int WIDTH = 4;
  localparam int DEPTH = 4;
  localparam int RECORDS = 4;

  logic [7:0] push_place;
  logic [2:0] count;
  logic empty;
  logic [DEPTH-1:0] space;
  logic [WIDTH-1:0] head;

  amv_window_queue #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .PTR_W  (2),
      .RECORDS(RECORDS),
      .PLACE_W(2)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .push_place(push_place),
      .pop       (pop),
      .count     (count),
      .empty     (empty),
      .space     (space),
      .head      (head)
  );

  // Start in reset, then run
  `include "amv_formal_reset.svh"
  `AMV_FORMAL_RESET_ONCE

  // The port places each record behind the earlier records of its group for this queue, pushes
  // only when the space flags allow it, and pops only a queue that is not empty
  logic [2:0] pushed;
  always_comb begin
    pushed = '0;
    for (int record = 0; record < RECORDS; record++) begin
      push_place[record*2+:2] = pushed[1:0];
      if (push[record]) begin
        assume (space[pushed[1:0]]);
        pushed = pushed + 1'b1;
      end
    end
    if (pop) assume (!empty);
  end

  // Reference queue, oldest at index 0
  logic [WIDTH-1:0] model[DEPTH+RECORDS];
  logic [2:0] model_count;
  logic [WIDTH-1:0] model_next[DEPTH+RECORDS];
  logic [3:0] next_count;

  always_comb begin
    for (int index = 0; index < DEPTH + RECORDS; index++) model_next[index] = model[index];
    next_count = {1'b0, model_count};
    if (pop) begin
      for (int index = 0; index < DEPTH + RECORDS - 1; index++) model_next[index] = model[index+1];
      next_count = next_count - 1'b1;
    end
    for (int record = 0; record < RECORDS; record++) begin
      if (push[record]) begin
        model_next[next_count] = push_data[record*WIDTH+:WIDTH];
        next_count = next_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= next_count[2:0];
      for (int index = 0; index < DEPTH + RECORDS; index++) model[index] <= model_next[index];
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_count : assert (count == model_count && empty == (model_count == 0));
      p_space : assert (space == {model_count == 0, model_count <= 1, model_count <= 2, model_count <= 3});
      p_order : assert (empty || head == model[0]);
    end
  end

endmodule
