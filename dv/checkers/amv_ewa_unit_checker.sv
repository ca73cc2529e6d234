// EWA unit checker
module amv_ewa_unit_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          ewa_frame_start,
    input logic          ewa_in_valid,
    input logic          ewa_in_ready,
    input logic [ 139:0] ewa_in_data,
    input logic          ewa_out_valid,
    input logic          ewa_out_ready,
    input logic [  23:0] ewa_out_mask,
    input logic [1655:0] ewa_out_data,
    input logic [  47:0] ewa_weight_sum,
    input logic          lat_ready,
    input logic          set_en,
    input logic          pipe_en
);

  localparam int LANES = 24;
  localparam int RECORD_W = 69;
  localparam int EOR_BIT = 68;
  localparam int WEIGHT_LSB = 26;
  localparam int ADDR_W = 26;

  logic duplicate;
  logic unmasked_data;
  logic token;

  // Two lanes of a group on one subpixel, or data in a lane outside the mask
  always_comb begin
    duplicate = 1'b0;
    unmasked_data = 1'b0;
    token = ewa_out_data[EOR_BIT];
    for (int first = 0; first < LANES; first++) begin
      if (!ewa_out_mask[first] && !(token && first == 0) &&
          ewa_out_data[first*RECORD_W+:RECORD_W] != '0) begin
        unmasked_data = 1'b1;
      end
      for (int second = first + 1; second < LANES; second++) begin
        if (ewa_out_mask[first] && ewa_out_mask[second] &&
            ewa_out_data[first*RECORD_W+:ADDR_W] == ewa_out_data[second*RECORD_W+:ADDR_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Handshakes
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewa_in_valid && !ewa_in_ready |=> ewa_in_valid && $stable(ewa_in_data));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewa_out_valid && !ewa_out_ready |=> ewa_out_valid && $stable(ewa_out_mask) && $stable(ewa_out_data));

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ewa_in_ready));

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ewa_out_valid));

  // Nothing is taken before the lattice tables of a frame are built
  a_ready_needs_tables :
  assert property (@(posedge clk) disable iff (!rst_n) ewa_in_ready |-> lat_ready);

  a_setup_stalls_with_output :
  assert property (@(posedge clk) disable iff (!rst_n) set_en |-> pipe_en);

  // Group contents
  a_group_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewa_out_valid |-> !$isunknown(ewa_out_mask) && !$isunknown(ewa_out_data));

  a_group_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewa_out_valid |-> (ewa_out_mask != '0) != token);

  a_token_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ewa_out_valid && token |-> ewa_out_data[RECORD_W+:(LANES-1)*RECORD_W] == '0 &&
                               ewa_out_data[WEIGHT_LSB+:EOR_BIT-WEIGHT_LSB] == '0);

  a_subpixels_differ :
  assert property (@(posedge clk) disable iff (!rst_n) ewa_out_valid |-> !duplicate);

  a_unmasked_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ewa_out_valid |-> !unmasked_data);

  // The emitted-weight count only grows within a frame
  a_weight_sum_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(ewa_frame_start) && !ewa_frame_start |-> ewa_weight_sum >= $past(ewa_weight_sum));

  c_stalled_output :
  cover property (@(posedge clk) disable iff (!rst_n) ewa_out_valid && !ewa_out_ready);

  c_token :
  cover property (@(posedge clk) disable iff (!rst_n) ewa_out_valid && ewa_out_ready && token);

endmodule
