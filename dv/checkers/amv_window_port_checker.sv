// Window port checker
module amv_window_port_checker #(
    parameter int RECORDS = 4,
    parameter int BANKS = 32,
    parameter int BANK_W = 5,
    parameter int PLACE_W = 2,
    parameter int ENTRY_W = 70,
    parameter int QUEUE_PTR_W = 2,
    parameter int LANE_W = 1 + BANK_W + PLACE_W + ENTRY_W,
    parameter int SLICE_W = RECORDS + RECORDS * LANE_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 main_valid,
    input logic [  SLICE_W-1:0] main_data,
    input logic                 skid_valid,
    input logic [  SLICE_W-1:0] skid_data,
    input logic [  RECORDS-1:0] take_mask,
    input logic [    BANKS-1:0] pop,
    input logic [QUEUE_PTR_W:0] queue_count[BANKS]
);

  // Recount the queue place of every record in a group from the records ahead of it
  function automatic logic places_ok(logic [SLICE_W-1:0] group);
    logic [LANE_W-1:0] lane[RECORDS];
    for (int record = 0; record < RECORDS; record++) lane[record] = group[record*LANE_W+:LANE_W];
    for (int record = 0; record < RECORDS; record++) begin
      logic [PLACE_W-1:0] place;
      place = '0;
      for (int other = 0; other < record; other++) begin
        if (!lane[other][LANE_W-1] &&
            lane[other][ENTRY_W+PLACE_W+:BANK_W] == lane[record][ENTRY_W+PLACE_W+:BANK_W]) begin
          place++;
        end
      end
      if (lane[record][ENTRY_W+:PLACE_W] != place) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A group in the input slice carries the places the port counted for it
  a_slice_places :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!main_valid || places_ok(main_data)) && (!skid_valid || places_ok(skid_data)))
  else $error("%m: a group in the input slice carries a wrong queue place");

  // Count the records taken and those the banks select
  int unsigned taken_count;
  int unsigned popped_count;
  int unsigned queued_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count  <= 0;
      popped_count <= 0;
    end else begin
      taken_count  <= taken_count + $countones(take_mask);
      popped_count <= popped_count + $countones(pop);
    end
  end

  always_comb begin
    queued_count = 0;
    for (int bank = 0; bank < BANKS; bank++) queued_count += queue_count[bank];
  end

  // The records taken and not yet selected are those in the bank queues
  a_unit_queued :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count - popped_count == queued_count)
  else $error("%m: %0d records taken, %0d selected, %0d queued", taken_count, popped_count, queued_count);

endmodule
