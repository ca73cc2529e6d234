// Window bank queue
module amv_window_queue #(
    parameter integer WIDTH   = 64,
    parameter integer DEPTH   = 4,
    parameter integer PTR_W   = 2,
    parameter integer RECORDS = 4,
    parameter integer PLACE_W = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [        RECORDS-1:0] push,
    input  wire [  RECORDS*WIDTH-1:0] push_data,
    input  wire [RECORDS*PLACE_W-1:0] push_place,
    input  wire                       pop,
    output reg  [            PTR_W:0] count,
    output reg                        empty,
    output reg  [          DEPTH-1:0] space,
    output wire [          WIDTH-1:0] head
);

  reg     [WIDTH-1:0] slot       [  0:DEPTH-1];
  reg     [PTR_W-1:0] write_ptr;
  reg     [PTR_W-1:0] read_ptr;
  reg     [PTR_W-1:0] place      [0:RECORDS-1];
  reg     [  PTR_W:0] pushed;
  wire    [  PTR_W:0] count_next;
  integer             record;
  integer             index;

  // Place each pushed record behind the records of its group for this queue, counted ahead in
  // the port so that the slot choice does not wait for the push
  always @(*) begin
    pushed = {(PTR_W + 1) {1'b0}};
    for (record = 0; record < RECORDS; record = record + 1) begin
      place[record] = write_ptr + push_place[record*PLACE_W+:PLACE_W];
      pushed = pushed + {{PTR_W{1'b0}}, push[record]};
    end
  end

  assign count_next = count + pushed - {{PTR_W{1'b0}}, pop};
  assign head = slot[read_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {(PTR_W + 1) {1'b0}};
      empty <= 1'b1;
      space <= {DEPTH{1'b1}};
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
    end else begin
      count <= count_next;
      empty <= count_next == {(PTR_W + 1) {1'b0}};
      for (index = 0; index < DEPTH; index = index + 1) begin
        space[index] <= count_next + index[PTR_W:0] < DEPTH[PTR_W+1:0];
      end
      write_ptr <= write_ptr + pushed[PTR_W-1:0];
      read_ptr  <= read_ptr + {{(PTR_W - 1) {1'b0}}, pop};
    end
  end

  // Write the slots
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      for (record = 0; record < RECORDS; record = record + 1) begin
        if (push[record] && place[record] == index[PTR_W-1:0]) begin
          slot[index] <= push_data[record*WIDTH+:WIDTH];
        end
      end
    end
  end

endmodule
