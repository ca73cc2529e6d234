// LDLT engine miter for M19
module amv_ldlt_engine_miter #(
    parameter integer LANES = 112,
    parameter integer TAG_W = 41,
    parameter integer MUL_TAG_W = 38
) (
    input wire         clk,
    input wire         rst_n,
    input wire         start,
    input wire [ 14:0] cfg_n,
    input wire [  6:0] cfg_p,
    input wire         in_valid,
    input wire [191:0] in_data,
    input wire         out_ready,

    // Shared outputs of the datapath units, free in every cycle
    input wire [LANES*32-1:0] lanes_operand_a,
    input wire [LANES*32-1:0] lanes_operand_b,
    input wire                dot_out_valid,
    input wire [        31:0] dot_out_word,
    input wire                dot_out_overflow,
    input wire [   TAG_W-1:0] dot_out_tag,
    input wire                dot_prod_valid,
    input wire [LANES*32-1:0] dot_prod_word,
    input wire [   LANES-1:0] dot_prod_overflow,
    input wire [   TAG_W-1:0] dot_prod_tag,
    input wire                recip_out_valid,
    input wire [        31:0] recip_out_word,
    input wire                recip_out_overflow,
    input wire [   TAG_W-1:0] recip_out_tag,
    input wire                mul_out_valid,
    input wire [        31:0] mul_out_word,
    input wire                mul_out_overflow,
    input wire [MUL_TAG_W-1:0] mul_out_tag,
    input wire                record_slot_free,
    input wire                record_out_valid,
    input wire [       255:0] record_out_data,
    input wire                record_out_last,
    input wire                record_idle
);

  `include "amv_sizes.vh"

  localparam integer OUT_W = 1 + 1 + 1 + 1 + AMV_VERTEX_W + 32 + 1 + 1 + 256 + 1;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;
  wire [     33:0] state_match;
  wire [      1:0] unit_match;
  wire             related;
  reg              reset_seen;

  // Hold reset in the first cycle
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Original and mutant on the same inputs
  amv_ldlt_engine u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .cfg_n        (cfg_n),
      .cfg_p        (cfg_p),
      .busy         (gold_out[0]),
      .done         (gold_out[1]),
      .fail_pivot   (gold_out[2]),
      .fail_overflow(gold_out[3]),
      .fail_column  (gold_out[4+:AMV_VERTEX_W]),
      .stall_count  (gold_out[4+AMV_VERTEX_W+:32]),
      .in_valid     (in_valid),
      .in_ready     (gold_out[36+AMV_VERTEX_W]),
      .in_data      (in_data),
      .out_valid    (gold_out[37+AMV_VERTEX_W]),
      .out_ready    (out_ready),
      .out_data     (gold_out[38+AMV_VERTEX_W+:256]),
      .out_last     (gold_out[294+AMV_VERTEX_W])
  );

  amv_ldlt_engine_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .cfg_n        (cfg_n),
      .cfg_p        (cfg_p),
      .busy         (mutant_out[0]),
      .done         (mutant_out[1]),
      .fail_pivot   (mutant_out[2]),
      .fail_overflow(mutant_out[3]),
      .fail_column  (mutant_out[4+:AMV_VERTEX_W]),
      .stall_count  (mutant_out[4+AMV_VERTEX_W+:32]),
      .in_valid     (in_valid),
      .in_ready     (mutant_out[36+AMV_VERTEX_W]),
      .in_data      (in_data),
      .out_valid    (mutant_out[37+AMV_VERTEX_W]),
      .out_ready    (out_ready),
      .out_data     (mutant_out[38+AMV_VERTEX_W+:256]),
      .out_last     (mutant_out[294+AMV_VERTEX_W])
  );

  // Relate the engine states: equal but for d_done, which may differ only while idle
  assign state_match = {
    u_gold.busy == u_mutant.busy,
    u_gold.done == u_mutant.done,
    u_gold.vertex_total == u_mutant.vertex_total,
    u_gold.band == u_mutant.band,
    u_gold.vertices_loaded == u_mutant.vertices_loaded,
    u_gold.first == u_mutant.first,
    u_gold.issue_finished == u_mutant.issue_finished,
    u_gold.column == u_mutant.column,
    u_gold.remaining == u_mutant.remaining,
    u_gold.column_mod == u_mutant.column_mod,
    u_gold.column_mod_prev == u_mutant.column_mod_prev,
    u_gold.column_mod_next == u_mutant.column_mod_next,
    u_gold.band_row == u_mutant.band_row && u_gold.l_row == u_mutant.l_row,
    u_gold.l_offset == u_mutant.l_offset && u_gold.l_last == u_mutant.l_last,
    u_gold.out_left == u_mutant.out_left && u_gold.history == u_mutant.history,
    u_gold.z_done == u_mutant.z_done && u_gold.w_done == u_mutant.w_done,
    !u_gold.busy || u_gold.d_done == u_mutant.d_done,
    u_gold.cur_off1 == u_mutant.cur_off1 && u_gold.cur_offhm1 == u_mutant.cur_offhm1,
    u_gold.cur_offh == u_mutant.cur_offh && u_gold.cur_offh1 == u_mutant.cur_offh1,
    u_gold.cur_rhs == u_mutant.cur_rhs,
    u_gold.next_vertex == u_mutant.next_vertex && u_gold.next_valid == u_mutant.next_valid,
    u_gold.row_pending == u_mutant.row_pending,
    u_gold.d_pending == u_mutant.d_pending && u_gold.z_pending == u_mutant.z_pending,
    u_gold.w_pending == u_mutant.w_pending,
    u_gold.r_wait_even == u_mutant.r_wait_even && u_gold.r_wait_odd == u_mutant.r_wait_odd,
    u_gold.recip_even == u_mutant.recip_even && u_gold.recip_odd == u_mutant.recip_odd,
    u_gold.e0_valid == u_mutant.e0_valid && u_gold.e0_kind == u_mutant.e0_kind
        && u_gold.e0_read_en == u_mutant.e0_read_en,
    u_gold.e0_read_rows == u_mutant.e0_read_rows && u_gold.e0_base == u_mutant.e0_base,
    u_gold.e0_limit == u_mutant.e0_limit && u_gold.e0_w_parity == u_mutant.e0_w_parity,
    u_gold.e0_addend == u_mutant.e0_addend && u_gold.e0_tag == u_mutant.e0_tag,
    u_gold.e1_valid == u_mutant.e1_valid && u_gold.e1_terms_en == u_mutant.e1_terms_en,
    u_gold.e1_addend == u_mutant.e1_addend && u_gold.e1_tag == u_mutant.e1_tag,
    u_gold.fail_pivot == u_mutant.fail_pivot && u_gold.fail_overflow == u_mutant.fail_overflow,
    u_gold.fail_column == u_mutant.fail_column && u_gold.stall_count == u_mutant.stall_count
  };

  // Every other unit input is a register in state_match, a shared unit output or a miter input,
  // so these two wires are all that is left for the shared outputs to stand in for the units
  assign unit_match = {
    u_gold.advance == u_mutant.advance,
    u_gold.fill_next == u_mutant.fill_next
  };

  assign related = &state_match;

  // Start from equal power-up states
  always @(*) begin
    if (!reset_seen) assume (related);
  end

  // Keep the states related, the unit inputs equal and the outputs equal
  assert property (@(posedge clk) related);
  assert property (@(posedge clk) &unit_match);
  assert property (@(posedge clk) gold_out == mutant_out);

endmodule

// Datapath units of both copies read one set of free outputs
module amv_ldlt_lanes #(
    parameter integer LANES = 112,
    parameter integer ADDR_W = 7,
    parameter integer GROUP = 16,
    parameter integer GROUPS = (LANES + GROUP - 1) / GROUP
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [  GROUPS-1:0] rd_en,
    input  wire [GROUPS*ADDR_W-1:0] rd_row,
    input  wire [  ADDR_W-1:0] rd_base,
    input  wire [    ADDR_W:0] rd_limit,
    input  wire [         1:0] rd_kind,
    input  wire                rd_parity,
    output wire [LANES*32-1:0] operand_a,
    output wire [LANES*32-1:0] operand_b,
    input  wire                l_wr_en,
    input  wire [  ADDR_W-1:0] l_wr_bank,
    input  wire [  ADDR_W-1:0] l_wr_row,
    input  wire [        31:0] l_wr_data,
    input  wire                d_wr_en,
    input  wire [  ADDR_W-1:0] d_wr_lane,
    input  wire [        31:0] d_wr_data,
    input  wire                z_wr_en,
    input  wire [  ADDR_W-1:0] z_wr_lane,
    input  wire [        31:0] z_wr_data,
    input  wire                w_wr_en,
    input  wire                w_wr_parity,
    input  wire [LANES*32-1:0] w_wr_data
);
  assign operand_a = amv_ldlt_engine_miter.lanes_operand_a;
  assign operand_b = amv_ldlt_engine_miter.lanes_operand_b;
endmodule

module amv_pcs_dot #(
    parameter integer LANES = 112,
    parameter integer SEG_W = 12,
    parameter integer TAG_W = 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire [LANES*32-1:0] in_a,
    input  wire [LANES*32-1:0] in_b,
    input  wire [   LANES-1:0] in_negate,
    input  wire                in_terms_en,
    input  wire [        31:0] in_addend,
    input  wire [   TAG_W-1:0] in_tag,
    output wire                out_valid,
    output wire [        31:0] out_word,
    output wire                out_overflow,
    output wire [   TAG_W-1:0] out_tag,
    output wire                prod_valid,
    output wire [LANES*32-1:0] prod_word,
    output wire [   LANES-1:0] prod_overflow,
    output wire [   TAG_W-1:0] prod_tag
);
  assign out_valid = amv_ldlt_engine_miter.dot_out_valid;
  assign out_word = amv_ldlt_engine_miter.dot_out_word;
  assign out_overflow = amv_ldlt_engine_miter.dot_out_overflow;
  assign out_tag = amv_ldlt_engine_miter.dot_out_tag;
  assign prod_valid = amv_ldlt_engine_miter.dot_prod_valid;
  assign prod_word = amv_ldlt_engine_miter.dot_prod_word;
  assign prod_overflow = amv_ldlt_engine_miter.dot_prod_overflow;
  assign prod_tag = amv_ldlt_engine_miter.dot_prod_tag;
endmodule

module amv_fp_recip #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [     31:0] in_word,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [     31:0] out_word,
    output wire             out_overflow,
    output wire [TAG_W-1:0] out_tag
);
  assign out_valid = amv_ldlt_engine_miter.recip_out_valid;
  assign out_word = amv_ldlt_engine_miter.recip_out_word;
  assign out_overflow = amv_ldlt_engine_miter.recip_out_overflow;
  assign out_tag = amv_ldlt_engine_miter.recip_out_tag;
endmodule

module amv_fp_mul #(
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [     31:0] in_a,
    input  wire [     31:0] in_b,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [     31:0] out_word,
    output wire             out_overflow,
    output wire [TAG_W-1:0] out_tag
);
  assign out_valid = amv_ldlt_engine_miter.mul_out_valid;
  assign out_word = amv_ldlt_engine_miter.mul_out_word;
  assign out_overflow = amv_ldlt_engine_miter.mul_out_overflow;
  assign out_tag = amv_ldlt_engine_miter.mul_out_tag;
endmodule

module amv_ldlt_record #(
    parameter integer BAND_W = 7
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire [BAND_W-1:0] band,
    input  wire              alloc,
    input  wire [BAND_W-1:0] alloc_fill,
    output wire              slot_free,
    input  wire              wr_en,
    input  wire [       1:0] wr_slot,
    input  wire [BAND_W-1:0] wr_word,
    input  wire [      31:0] wr_data,
    input  wire              wr_last,
    output wire              out_valid,
    input  wire              out_ready,
    output wire [     255:0] out_data,
    output wire              out_last,
    output wire              idle
);
  assign slot_free = amv_ldlt_engine_miter.record_slot_free;
  assign out_valid = amv_ldlt_engine_miter.record_out_valid;
  assign out_data = amv_ldlt_engine_miter.record_out_data;
  assign out_last = amv_ldlt_engine_miter.record_out_last;
  assign idle = amv_ldlt_engine_miter.record_idle;
endmodule
