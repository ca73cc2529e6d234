// Window checker
module amv_window_checker #(
    parameter int UNITS = 4,
    parameter int BANKS = 16,
    parameter int ADDR_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              win_frame_start,
    input logic [UNITS-1:0]  unit_take,
    input logic [UNITS-1:0]  unit_late,
    input logic [UNITS-1:0]  unit_early,
    input logic [      68:0] unit_record [UNITS],
    input logic [ADDR_W-1:0] unit_addr   [UNITS],
    input logic [BANKS-1:0]  route_valid,
    input logic [BANKS-1:0]  route_clear,
    input logic [ADDR_W-1:0] route_addr  [BANKS],
    input logic [      15:0] route_weight[BANKS],
    input logic [      17:0] taken_weight,
    input logic [      17:0] late_weight,
    input logic [      17:0] early_weight,
    input logic [      47:0] win_sum_in,
    input logic [      47:0] win_sum_late,
    input logic [      47:0] win_sum_early
);

  localparam int EOR_BIT = 68;
  localparam int ROW_LSB = 14;

  // Row that owns each bank address between two clears
  int unsigned owner[int unsigned];
  logic        reassigned;
  int unsigned reassigned_row;
  int unsigned reassigned_owner;
  logic [47:0] routed_weight;
  logic [47:0] routed_weight_s1;
  logic [47:0] routed_weight_s2;
  logic [47:0] accumulated;

  always_comb begin
    routed_weight = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (route_valid[bank] && !route_clear[bank]) routed_weight += route_weight[bank];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner.delete();
      reassigned = 1'b0;
    end else begin
      reassigned = 1'b0;
      for (int unit = 0; unit < UNITS; unit++) begin
        if (unit_take[unit] && !unit_record[unit][EOR_BIT] && !unit_late[unit] && !unit_early[unit]) begin
          int unsigned key;
          int unsigned row;
          key = {unit_record[unit][3:0], 16'(unit_addr[unit])};
          row = unit_record[unit][ROW_LSB+:12];
          if (owner.exists(key) && owner[key] != row) begin
            reassigned = 1'b1;
            reassigned_row = row;
            reassigned_owner = owner[key];
          end
          owner[key] = row;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (route_valid[bank] && route_clear[bank]) owner.delete({4'(bank), 16'(route_addr[bank])});
      end
    end
  end

  // Follow the window's two sum stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routed_weight_s1 <= '0;
      routed_weight_s2 <= '0;
      accumulated <= '0;
    end else if (win_frame_start) begin
      routed_weight_s1 <= '0;
      routed_weight_s2 <= '0;
      accumulated <= '0;
    end else begin
      routed_weight_s1 <= routed_weight;
      routed_weight_s2 <= routed_weight_s1;
      accumulated <= accumulated + routed_weight_s2;
    end
  end

  // A live row keeps its slot until its retire clears it
  a_live_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !reassigned)
  else $error("%m: row %0d accumulated onto live row %0d", reassigned_row, reassigned_owner);

  // Every contribution taken is late, early or accumulated, exactly once
  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) 48'(taken_weight) == 48'(late_weight) + 48'(early_weight) + routed_weight_s1)
  else $error("%m: taken weight %0d is not late plus early plus routed", taken_weight);

  a_sums_split :
  assert property (@(posedge clk) disable iff (!rst_n) win_sum_in == win_sum_late + win_sum_early + accumulated)
  else $error("%m: weight in %0d is not late plus early plus accumulated", win_sum_in);

endmodule
