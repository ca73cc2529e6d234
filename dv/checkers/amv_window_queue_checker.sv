// Window bank queue checker
module amv_window_queue_checker #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 4,
    parameter int PTR_W   = 2,
    parameter int RECORDS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      RECORDS-1:0] push,
    input logic [RECORDS*WIDTH-1:0] push_data,
    input logic                     pop,
    input logic [          PTR_W:0] count,
    input logic                     empty,
    input logic [        DEPTH-1:0] space,
    input logic [        WIDTH-1:0] head,
    input logic [        PTR_W-1:0] write_ptr,
    input logic [        PTR_W-1:0] read_ptr
);

  // Reference queue, oldest first
  logic [WIDTH-1:0] model[$];
  logic [DEPTH-1:0] space_expected;
  int unsigned      model_count;
  logic [WIDTH-1:0] model_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) void'(model.pop_front());
      for (int record = 0; record < RECORDS; record++) begin
        if (push[record]) model.push_back(push_data[record*WIDTH+:WIDTH]);
      end
    end
    model_count = model.size();
    model_head  = model.size() != 0 ? model[0] : '0;
    for (int index = 0; index < DEPTH; index++) space_expected[index] = model_count + index < DEPTH;
  end

  // Level, empty and space flags follow the reference, and the head is its oldest record
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count && empty == (model_count == 0))
  else $error("%m: level %0d, expected %0d", count, model_count);

  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) space == space_expected)
  else $error("%m: space flags %b, expected %b", space, space_expected);

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head == model_head)
  else $error("%m: head is not the oldest record");

  // The level, flags and pointers agree with each other
  logic [DEPTH-1:0] space_from_count;
  always_comb begin
    for (int index = 0; index < DEPTH; index++) space_from_count[index] = count + index < DEPTH;
  end

  a_queue_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= DEPTH && empty == (count == 0) && space == space_from_count &&
      write_ptr == PTR_W'(read_ptr + count))
  else $error("%m: level %0d disagrees with the flags or the pointers", count);

endmodule
