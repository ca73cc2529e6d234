// LDLT engine checker
module amv_ldlt_engine_checker #(
    parameter int LANES = 112,
    parameter int COL_W = 15,
    parameter int BAND_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              busy,
    input logic [ COL_W-1:0] cfg_n,
    input logic [BAND_W-1:0] cfg_p,
    input logic              in_valid,
    input logic              in_ready,
    input logic              out_valid,
    input logic              out_ready,
    input logic [     255:0] out_data,
    input logic              out_last,
    input logic              issue_l,
    input logic [       6:0] l_row,
    input logic              issue_w,
    input logic              w_has_l,
    input logic [       6:0] band_row,
    input logic [ LANES-1:0] row_pending,
    input logic              recip_valid,
    input logic              recip_parity,
    input logic [ COL_W-1:0] recip_column,
    input logic              mul_in_valid,
    input logic              dot_parity,
    input logic [ COL_W-1:0] dot_column,
    input logic              fifo_push,
    input logic              fifo_in_ready
);

  logic [COL_W-1:0] recip_slot_column[2];
  logic [      1:0] recip_slot_valid;

  // Track which column's reciprocal each parity slot holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_slot_valid <= 2'b00;
    end else if (start && !busy) begin
      recip_slot_valid <= 2'b00;
    end else if (recip_valid) begin
      recip_slot_valid[recip_parity] <= 1'b1;
      recip_slot_column[recip_parity] <= recip_column;
    end
  end

  // No transfer is offered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      assert ((in_ready !== 1'b1) && (out_valid !== 1'b1))
      else $error("ldlt engine: handshake active in reset");
    end
  end

  // Problem size in range
  property p_config;
    @(posedge clk) disable iff (!rst_n) (start && !busy) |-> (cfg_p >= 3 && cfg_p <= 111 && cfg_n >= 2);
  endproperty
  a_config : assert property (p_config) else $error("ldlt engine: problem size out of range");

  // Records hold until taken
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> (out_valid && $stable(out_data)
                                                                     && $stable(out_last));
  endproperty
  a_out_hold : assert property (p_out_hold) else $error("ldlt engine: record beat dropped or changed");

  // Input is taken only while a problem runs
  property p_in_busy;
    @(posedge clk) disable iff (!rst_n) in_ready |-> busy;
  endproperty
  a_in_busy : assert property (p_in_busy) else $error("ldlt engine: input ready while idle");

  // A row is never written by two ops in flight
  property p_row_l;
    @(posedge clk) disable iff (!rst_n) issue_l |-> !row_pending[l_row];
  endproperty
  a_row_l : assert property (p_row_l) else $error("ldlt engine: L issued to a pending row");

  property p_row_w;
    @(posedge clk) disable iff (!rst_n) (issue_w && w_has_l) |-> !row_pending[band_row];
  endproperty
  a_row_w : assert property (p_row_w) else $error("ldlt engine: last band row issued while pending");

  // The scaling multiply sees its own column's reciprocal
  property p_recip_ready;
    @(posedge clk) disable iff (!rst_n) mul_in_valid |-> (recip_slot_valid[dot_parity]
                                                        && recip_slot_column[dot_parity] == dot_column);
  endproperty
  a_recip_ready : assert property (p_recip_ready) else $error("ldlt engine: reciprocal not ready at use");

  // The record FIFO always has room for a beat read
  property p_fifo_room;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready;
  endproperty
  a_fifo_room : assert property (p_fifo_room) else $error("ldlt engine: record FIFO overrun");

  // Remember whether the running band is shorter than the scalar product's latency
  localparam int DOT_LATENCY = 14;

  logic short_band;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_band <= 1'b0;
    end else if (start && !busy) begin
      short_band <= (cfg_p < DOT_LATENCY);
    end
  end

  // Short band factorized to the end
  c_short_band : cover property (@(posedge clk) disable iff (!rst_n) short_band && $fell(busy));

endmodule
