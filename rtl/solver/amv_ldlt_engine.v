// Banded LDLT engine with forward substitution
module amv_ldlt_engine (
    clk,
    rst_n,
    start,
    cfg_n,
    cfg_p,
    busy,
    done,
    fail_pivot,
    fail_overflow,
    fail_column,
    stall_count,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    out_last
);

  `include "amv_sizes.vh"
  `include "amv_axi.vh"
  `include "amv_fp.vh"
  `include "amv_if.vh"

  parameter integer LANES = AMV_BAND_MAX;

  input wire clk;
  input wire rst_n;

  // Problem control
  input wire start;
  input wire [AMV_VERTEX_W-1:0] cfg_n;
  input wire [AMV_BAND_W-1:0] cfg_p;
  output reg busy;
  output reg done;
  output reg fail_pivot;
  output reg fail_overflow;
  output reg [AMV_VERTEX_W-1:0] fail_column;
  output reg [31:0] stall_count;

  // Assembled columns
  input wire in_valid;
  output wire in_ready;
  input wire [AMV_ASM_COL_W-1:0] in_data;

  // L/y records
  output wire out_valid;
  input wire out_ready;
  output wire [AMV_AXI_DATA_W-1:0] out_data;
  output wire out_last;

  localparam integer ADDR_W = 7;
  localparam integer COL_W = AMV_VERTEX_W;
  localparam integer LIMIT_W = ADDR_W + 1;
  localparam [ADDR_W-1:0] LAST_ROW = LANES[ADDR_W-1:0] - 1'b1;
  localparam [ADDR_W:0] HISTORY_FULL = LANES[ADDR_W:0];
  // Reciprocal latency; an op may issue this long after its column's pivot
  // because the reciprocal is only needed at the multiply behind the sum
  localparam integer RECIP_LAT = 22;
  localparam integer WAIT_W = 5;
  localparam integer ROW_SLOTS = 1 << ADDR_W;
  localparam integer READ_GROUP = 16;
  localparam integer READ_GROUPS = (LANES + READ_GROUP - 1) / READ_GROUP;

  localparam [1:0] KIND_D = 2'd0;
  localparam [1:0] KIND_Z = 2'd1;
  localparam [1:0] KIND_L = 2'd2;
  localparam [1:0] KIND_W = 2'd3;

  // Op tag: {column, record last, word, row, lane, parity, has_l, kind}
  localparam integer TAG_W = COL_W + 1 + AMV_BAND_W + ADDR_W + ADDR_W + 1 + 1 + 2;
  // Multiply tag: {column, record last, word, row, lane, is_l}
  localparam integer MUL_TAG_W = COL_W + 1 + AMV_BAND_W + ADDR_W + ADDR_W + 1;

  // Problem and column state
  reg  [      COL_W-1:0] vertex_total;
  reg  [   AMV_BAND_W-1:0] band;
  reg  [      COL_W-1:0] vertices_loaded;
  reg                    first;
  reg                    issue_finished;
  reg  [      COL_W-1:0] column;
  reg  [      COL_W-1:0] remaining;
  reg  [     ADDR_W-1:0] column_mod;
  reg  [     ADDR_W-1:0] column_mod_prev;
  reg  [     ADDR_W-1:0] column_mod_next;
  reg  [     ADDR_W-1:0] band_row;
  reg  [     ADDR_W-1:0] l_row;
  reg  [   AMV_BAND_W:0] l_offset;
  reg  [   AMV_BAND_W:0] l_last;
  reg  [   AMV_BAND_W:0] out_left;
  reg  [     ADDR_W:0]   history;
  reg                    z_done;
  reg                    w_done;
  reg                    d_done;

  // Vertex words
  reg  [             31:0] cur_off1;
  reg  [             31:0] cur_offhm1;
  reg  [             31:0] cur_offh;
  reg  [             31:0] cur_offh1;
  reg  [             31:0] cur_rhs;
  reg  [ AMV_ASM_COL_W-1:0] next_vertex;
  reg                      next_valid;

  // Scoreboard, one bit for every row index; rows from LANES up are never set
  reg  [  ROW_SLOTS-1:0] row_pending;
  reg                    d_pending;
  reg                    z_pending;
  reg                    w_pending;
  reg  [     WAIT_W-1:0] r_wait_even;
  reg  [     WAIT_W-1:0] r_wait_odd;
  reg  [             31:0] recip_even;
  reg  [             31:0] recip_odd;

  // Issue stage and operand stage
  reg                    e0_valid;
  reg  [            1:0] e0_kind;
  reg  [     ADDR_W-1:0] e0_base;
  reg  [    LIMIT_W-1:0] e0_limit;
  reg                    e0_w_parity;
  reg  [             31:0] e0_addend;
  reg  [      TAG_W-1:0] e0_tag;
  reg                    e1_valid;
  reg                    e1_terms_en;
  reg  [             31:0] e1_addend;
  reg  [      TAG_W-1:0] e1_tag;

  // Keep the read enable and row copies apart, one for every group of lane
  // banks. Synthesis would otherwise join them and drive all banks from one flop.
  (* keep *) reg [       READ_GROUPS-1:0] e0_read_en;
  (* keep *) reg [READ_GROUPS*ADDR_W-1:0] e0_read_rows;
  wire           [            ADDR_W-1:0] read_row_next;

  // Issue decision
  wire                   r_ok;
  wire                   w_has_l;
  wire                   w_want;
  wire                   w_ok;
  wire                   d_want;
  wire                   d_ok;
  wire                   l_first;
  wire                   col_is_l;
  wire                   col_is_z;
  wire                   col_ok;
  wire                   issue_w;
  wire                   issue_d;
  wire                   issue_l;
  wire                   issue_z;
  wire                   issue_any;
  wire                   issue_out;
  wire [   AMV_BAND_W:0] l_offset_next;
  wire                   complete_next;
  wire                   slot_free;
  wire                   advance;
  wire                   finish;
  wire                   wait_scoreboard;
  wire [   AMV_BAND_W:0] band_ext;
  wire [    LIMIT_W-1:0] limit_next;
  wire [    LIMIT_W-1:0] limit_current;
  wire [    LIMIT_W-1:0] limit_l;
  wire [   AMV_BAND_W:0] band_left;
  wire [      COL_W-1:0] remaining_next;
  wire [ AMV_BAND_W-1:0] fill_next;
  wire [   AMV_BAND_W:0] offset_h;
  wire [   AMV_BAND_W:0] offset_hm1;
  reg  [             31:0] l_addend;

  // Datapath outputs
  wire [ LANES*32-1:0]   operand_a;
  wire [ LANES*32-1:0]   operand_b;
  wire                   dot_valid;
  wire [             31:0] dot_word;
  wire                   dot_overflow;
  wire [      TAG_W-1:0] dot_tag;
  wire                   prod_valid;
  wire [ LANES*32-1:0]   prod_word;
  wire [      LANES-1:0] prod_overflow;
  wire [      TAG_W-1:0] prod_tag;
  wire                   recip_valid;
  wire [             31:0] recip_word;
  wire                   recip_overflow;
  wire [      TAG_W-1:0] recip_tag;
  wire                   mul_in_valid;
  wire [  MUL_TAG_W-1:0] mul_in_tag;
  wire                   mul_valid;
  wire [             31:0] mul_word;
  wire                   mul_overflow;
  wire [  MUL_TAG_W-1:0] mul_tag;
  wire                   record_idle;

  // Tag fields
  wire [      COL_W-1:0] dot_column;
  wire                   dot_last;
  wire [ AMV_BAND_W-1:0] dot_word_index;
  wire [     ADDR_W-1:0] dot_row;
  wire [     ADDR_W-1:0] dot_lane;
  wire                   dot_parity;
  wire                   dot_has_l;
  wire [            1:0] dot_kind;
  wire [      COL_W-1:0] prod_column;
  wire                   prod_parity;
  wire [            1:0] prod_kind;
  wire [      COL_W-1:0] recip_column;
  wire                   recip_parity;
  wire [      COL_W-1:0] mul_column;
  wire                   mul_last;
  wire [ AMV_BAND_W-1:0] mul_word_index;
  wire [     ADDR_W-1:0] mul_row;
  wire [     ADDR_W-1:0] mul_lane;
  wire                   mul_is_l;

  // Fail events
  wire                   event_dot;
  wire                   event_pivot;
  wire                   event_prod;
  wire                   event_recip;
  wire                   event_mul;
  reg                    event_any;
  reg  [      COL_W-1:0] event_column;

  assign {dot_column, dot_last, dot_word_index, dot_row, dot_lane, dot_parity, dot_has_l, dot_kind} = dot_tag;
  assign prod_column = prod_tag[TAG_W-1-:COL_W];
  assign prod_parity = prod_tag[3];
  assign prod_kind = prod_tag[1:0];
  assign recip_column = recip_tag[TAG_W-1-:COL_W];
  assign recip_parity = recip_tag[3];
  assign {mul_column, mul_last, mul_word_index, mul_row, mul_lane, mul_is_l} = mul_tag;

  function [ADDR_W-1:0] wrap_inc;
    input [ADDR_W-1:0] value;
    wrap_inc = (value == LAST_ROW) ? {ADDR_W{1'b0}} : value + 1'b1;
  endfunction

  function [LIMIT_W-1:0] limit_min;
    input [LIMIT_W-1:0] a;
    input [LIMIT_W-1:0] b;
    limit_min = (a < b) ? a : b;
  endfunction

  // Decide the op of this cycle: W and D of the next column first, then the
  // current column in the order L(c+1), z, L(c+2) ... L(c+p-1)
  assign band_ext = {1'b0, band};
  assign r_ok = column[0] ? (r_wait_odd == {WAIT_W{1'b0}}) : (r_wait_even == {WAIT_W{1'b0}});
  assign w_has_l = ({{(COL_W - AMV_BAND_W) {1'b0}}, band} <= remaining);
  assign w_want = !first && !w_done && (remaining != {COL_W{1'b0}}) && (l_offset != 1);
  assign w_ok = w_want && !row_pending[column_mod_next] && !d_pending
              && (!w_has_l || (r_ok && !row_pending[band_row]));
  assign d_want = (first || w_done) && !d_done && (remaining != {COL_W{1'b0}});
  assign d_ok = d_want && next_valid && !w_pending && !row_pending[column_mod_next];

  assign l_first = (l_offset == 1) && (l_last != {(AMV_BAND_W + 1) {1'b0}});
  assign col_is_l = !first && (l_first || (z_done && (l_offset <= l_last)));
  assign col_is_z = !first && !l_first && !z_done;
  assign col_ok = (col_is_l && r_ok && !row_pending[l_row])
                || (col_is_z && r_ok && !z_pending && !row_pending[column_mod]);

  assign issue_w = busy && w_ok;
  assign issue_d = busy && !w_ok && d_ok;
  assign issue_l = busy && !w_ok && !d_ok && col_ok && col_is_l;
  assign issue_z = busy && !w_ok && !d_ok && col_ok && col_is_z;
  assign issue_any = issue_w || issue_d || issue_l || issue_z;
  assign issue_out = issue_l || issue_z || (issue_w && w_has_l);

  // Column ends once all its ops are issued; move on in the same cycle
  assign l_offset_next = l_offset + {{AMV_BAND_W{1'b0}}, issue_l};
  assign complete_next = first ? (d_done || issue_d)
                       : ((z_done || issue_z) && (l_offset_next > l_last)
                          && ((remaining == {COL_W{1'b0}}) || ((w_done || issue_w) && (d_done || issue_d))));
  assign advance = busy && !issue_finished && complete_next && (remaining != {COL_W{1'b0}}) && slot_free;
  assign finish = busy && !issue_finished && complete_next && (remaining == {COL_W{1'b0}});

  assign remaining_next = remaining - 1'b1;
  assign band_left = (remaining_next >= {{(COL_W - AMV_BAND_W) {1'b0}}, band}) ? band_ext
                   : {1'b0, remaining_next[AMV_BAND_W-1:0]};
  assign fill_next = band_left[AMV_BAND_W-1:0];

  // Stalls count only cycles lost to the scoreboard
  assign wait_scoreboard = busy && !issue_finished && !issue_any
                         && ((w_want && !w_ok) || (d_want && next_valid && !d_ok) || col_is_l || col_is_z);

  // Lane limits: columns back from the newest one that take part
  assign limit_next = first ? {LIMIT_W{1'b0}} : limit_min(history + 1'b1, band_ext);
  assign limit_current = limit_min(history, band_ext);
  assign limit_l = limit_min(history, band_ext - l_offset);

  // Band entry of row c + o: offsets 1, h-1, h and h+1 = p; at h = 2 the
  // first two meet and only the non-zero one applies
  assign offset_h = band_ext - 1'b1;
  assign offset_hm1 = offset_h - 1'b1;

  always @(*) begin
    l_addend = AMV_FP_ZERO;
    if ((l_offset == 1) && !cur_off1[AMV_FP_ZERO_BIT]) begin
      l_addend = cur_off1;
    end else if (l_offset == offset_hm1) begin
      l_addend = cur_offhm1;
    end else if (l_offset == 1) begin
      l_addend = cur_off1;
    end else if (l_offset == offset_h) begin
      l_addend = cur_offh;
    end
  end

  // Problem start, input and column advance
  assign in_ready = busy && !next_valid && (vertices_loaded != vertex_total);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      vertex_total <= {COL_W{1'b0}};
      band <= {AMV_BAND_W{1'b0}};
      vertices_loaded <= {COL_W{1'b0}};
      first <= 1'b0;
      issue_finished <= 1'b0;
      column <= {COL_W{1'b0}};
      remaining <= {COL_W{1'b0}};
      column_mod <= {ADDR_W{1'b0}};
      column_mod_prev <= {ADDR_W{1'b0}};
      column_mod_next <= {ADDR_W{1'b0}};
      band_row <= {ADDR_W{1'b0}};
      l_row <= {ADDR_W{1'b0}};
      l_offset <= {(AMV_BAND_W + 1) {1'b0}};
      l_last <= {(AMV_BAND_W + 1) {1'b0}};
      out_left <= {(AMV_BAND_W + 1) {1'b0}};
      history <= {(ADDR_W + 1) {1'b0}};
      z_done <= 1'b0;
      w_done <= 1'b0;
      d_done <= 1'b0;
      next_valid <= 1'b0;
      stall_count <= 32'd0;
    end else begin
      done <= 1'b0;
      if (!busy) begin
        if (start) begin
          busy <= 1'b1;
          vertex_total <= cfg_n;
          band <= cfg_p;
          vertices_loaded <= {COL_W{1'b0}};
          first <= 1'b1;
          issue_finished <= 1'b0;
          column <= {COL_W{1'b1}};
          remaining <= cfg_n;
          column_mod <= LAST_ROW;
          column_mod_prev <= LAST_ROW - 1'b1;
          column_mod_next <= {ADDR_W{1'b0}};
          band_row <= cfg_p - 1'b1;
          history <= {(ADDR_W + 1) {1'b0}};
          z_done <= 1'b1;
          w_done <= 1'b1;
          d_done <= 1'b0;
          l_offset <= {{AMV_BAND_W{1'b0}}, 1'b1};
          l_last <= {(AMV_BAND_W + 1) {1'b0}};
          next_valid <= 1'b0;
          stall_count <= 32'd0;
        end
      end else begin
        if (in_valid && in_ready) begin
          next_valid <= 1'b1;
          vertices_loaded <= vertices_loaded + 1'b1;
        end
        if (wait_scoreboard) begin
          stall_count <= stall_count + 1'b1;
        end
        if (issue_z) begin
          z_done <= 1'b1;
        end
        if (issue_w) begin
          w_done <= 1'b1;
        end
        if (issue_d) begin
          d_done <= 1'b1;
        end
        if (issue_l) begin
          l_offset <= l_offset_next;
          l_row <= wrap_inc(l_row);
        end
        if (issue_out) begin
          out_left <= out_left - 1'b1;
        end
        if (finish) begin
          issue_finished <= 1'b1;
        end
        if (advance) begin
          first <= 1'b0;
          column <= column + 1'b1;
          remaining <= remaining_next;
          column_mod_prev <= column_mod;
          column_mod <= column_mod_next;
          column_mod_next <= wrap_inc(column_mod_next);
          l_row <= wrap_inc(column_mod_next);
          band_row <= wrap_inc(band_row);
          history <= first ? {(ADDR_W + 1) {1'b0}}
                   : (history == HISTORY_FULL) ? history : history + 1'b1;
          l_offset <= {{AMV_BAND_W{1'b0}}, 1'b1};
          l_last <= (band_left == band_ext) ? band_ext - 1'b1 : band_left;
          out_left <= band_left + 1'b1;
          z_done <= 1'b0;
          w_done <= 1'b0;
          d_done <= 1'b0;
          next_valid <= 1'b0;
        end
        if (issue_finished && record_idle) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Vertex words move from the next register to the current one on advance
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      next_vertex <= in_data;
    end
    if (advance) begin
      cur_off1 <= next_vertex[AMV_ASM_OFF1_LSB+:32];
      cur_offhm1 <= next_vertex[AMV_ASM_OFFHM1_LSB+:32];
      cur_offh <= next_vertex[AMV_ASM_OFFH_LSB+:32];
      cur_offh1 <= next_vertex[AMV_ASM_OFFH1_LSB+:32];
      cur_rhs <= next_vertex[AMV_ASM_RHS_LSB+:32];
    end
  end

  // Scoreboard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pending <= {ROW_SLOTS{1'b0}};
      d_pending <= 1'b0;
      z_pending <= 1'b0;
      w_pending <= 1'b0;
      r_wait_even <= {WAIT_W{1'b0}};
      r_wait_odd <= {WAIT_W{1'b0}};
    end else begin
      if (mul_valid && mul_is_l) begin
        row_pending[mul_row] <= 1'b0;
      end
      if (issue_l) begin
        row_pending[l_row] <= 1'b1;
      end
      if (issue_w && w_has_l) begin
        row_pending[band_row] <= 1'b1;
      end
      if (issue_d) begin
        d_pending <= 1'b1;
      end else if (dot_valid && (dot_kind == KIND_D)) begin
        d_pending <= 1'b0;
      end
      if (issue_z) begin
        z_pending <= 1'b1;
      end else if (dot_valid && (dot_kind == KIND_Z)) begin
        z_pending <= 1'b0;
      end
      if (issue_w) begin
        w_pending <= 1'b1;
      end else if (prod_valid && (prod_kind == KIND_W)) begin
        w_pending <= 1'b0;
      end
      if (issue_d && column[0]) begin
        r_wait_even <= RECIP_LAT[WAIT_W-1:0];
      end else if (r_wait_even != {WAIT_W{1'b0}}) begin
        r_wait_even <= r_wait_even - 1'b1;
      end
      if (issue_d && !column[0]) begin
        r_wait_odd <= RECIP_LAT[WAIT_W-1:0];
      end else if (r_wait_odd != {WAIT_W{1'b0}}) begin
        r_wait_odd <= r_wait_odd - 1'b1;
      end
    end
  end

  // Register the issued op
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid   <= 1'b0;
      e0_read_en <= {READ_GROUPS{1'b0}};
    end else begin
      e0_valid   <= issue_any;
      e0_read_en <= {READ_GROUPS{issue_any}};
    end
  end

  assign read_row_next = (issue_w || issue_d) ? column_mod_next : issue_z ? column_mod : l_row;

  always @(posedge clk) begin
    e0_read_rows <= {READ_GROUPS{read_row_next}};
  end

  always @(posedge clk) begin
    if (issue_w) begin
      e0_kind <= KIND_W;
      e0_base <= column_mod;
      e0_limit <= limit_next;
      e0_w_parity <= ~column[0];
      e0_addend <= cur_offh1;
      e0_tag <= {column, out_left == 1, band, band_row, column_mod, column[0], w_has_l, KIND_W};
    end else if (issue_d) begin
      e0_kind <= KIND_D;
      e0_base <= column_mod;
      e0_limit <= limit_next;
      e0_w_parity <= ~column[0];
      e0_addend <= next_vertex[AMV_ASM_DIAG_LSB+:32];
      e0_tag <= {column + 1'b1, 1'b0, {AMV_BAND_W{1'b0}}, column_mod_next, column_mod_next, ~column[0],
                 1'b0, KIND_D};
    end else if (issue_z) begin
      e0_kind <= KIND_Z;
      e0_base <= column_mod_prev;
      e0_limit <= limit_current;
      e0_w_parity <= column[0];
      e0_addend <= cur_rhs;
      e0_tag <= {column, out_left == 1, {AMV_BAND_W{1'b0}}, column_mod, column_mod, column[0], 1'b0,
                 KIND_Z};
    end else begin
      e0_kind <= KIND_L;
      e0_base <= column_mod_prev;
      e0_limit <= limit_l;
      e0_w_parity <= column[0];
      e0_addend <= l_addend;
      e0_tag <= {column, out_left == 1, l_offset[AMV_BAND_W-1:0], l_row, column_mod, column[0], 1'b1,
                 KIND_L};
    end
  end

  amv_ldlt_lanes #(
      .LANES (LANES),
      .ADDR_W(ADDR_W),
      .GROUP (READ_GROUP)
  ) u_lanes (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (e0_read_en),
      .rd_row     (e0_read_rows),
      .rd_base    (e0_base),
      .rd_limit   (e0_limit),
      .rd_kind    (e0_kind),
      .rd_parity  (e0_w_parity),
      .operand_a  (operand_a),
      .operand_b  (operand_b),
      .l_wr_en    (mul_valid && mul_is_l),
      .l_wr_bank  (mul_lane),
      .l_wr_row   (mul_row),
      .l_wr_data  (mul_word),
      .d_wr_en    (dot_valid && (dot_kind == KIND_D)),
      .d_wr_lane  (dot_lane),
      .d_wr_data  (dot_word),
      .z_wr_en    (dot_valid && (dot_kind == KIND_Z)),
      .z_wr_lane  (dot_lane),
      .z_wr_data  (dot_word),
      .w_wr_en    (prod_valid && (prod_kind == KIND_W)),
      .w_wr_parity(~prod_parity),
      .w_wr_data  (prod_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= e0_valid;
    end
  end

  always @(posedge clk) begin
    e1_terms_en <= (e0_kind != KIND_W);
    e1_addend <= e0_addend;
    e1_tag <= e0_tag;
  end

  // Scalar product: every term enters as -L(i,k) times its operand
  amv_pcs_dot #(
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_dot (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (e1_valid),
      .in_a         (operand_a),
      .in_b         (operand_b),
      .in_negate    ({LANES{1'b1}}),
      .in_terms_en  (e1_terms_en),
      .in_addend    (e1_addend),
      .in_tag       (e1_tag),
      .out_valid    (dot_valid),
      .out_word     (dot_word),
      .out_overflow (dot_overflow),
      .out_tag      (dot_tag),
      .prod_valid   (prod_valid),
      .prod_word    (prod_word),
      .prod_overflow(prod_overflow),
      .prod_tag     (prod_tag)
  );

  // Pivot reciprocal, kept per column parity
  amv_fp_recip #(
      .TAG_W(TAG_W)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (dot_valid && (dot_kind == KIND_D)),
      .in_word     (dot_word),
      .in_tag      (dot_tag),
      .out_valid   (recip_valid),
      .out_word    (recip_word),
      .out_overflow(recip_overflow),
      .out_tag     (recip_tag)
  );

  always @(posedge clk) begin
    if (recip_valid && !recip_parity) begin
      recip_even <= recip_word;
    end
    if (recip_valid && recip_parity) begin
      recip_odd <= recip_word;
    end
  end

  // Scale z and the L sums by the reciprocal
  assign mul_in_valid = dot_valid && ((dot_kind == KIND_Z) || (dot_kind == KIND_L)
                                      || ((dot_kind == KIND_W) && dot_has_l));
  assign mul_in_tag = {dot_column, dot_last, dot_word_index, dot_row, dot_lane, dot_kind != KIND_Z};

  amv_fp_mul #(
      .TAG_W(MUL_TAG_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (mul_in_valid),
      .in_a        (dot_word),
      .in_b        (dot_parity ? recip_odd : recip_even),
      .in_tag      (mul_in_tag),
      .out_valid   (mul_valid),
      .out_word    (mul_word),
      .out_overflow(mul_overflow),
      .out_tag     (mul_tag)
  );

  amv_ldlt_record #(
      .BAND_W(AMV_BAND_W)
  ) u_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start && !busy),
      .band      (band),
      .alloc     (advance),
      .alloc_fill(fill_next),
      .slot_free (slot_free),
      .wr_en     (mul_valid),
      .wr_slot   (mul_column[1:0]),
      .wr_word   (mul_word_index),
      .wr_data   (mul_word),
      .wr_last   (mul_last),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last),
      .idle      (record_idle)
  );

  // Failure flags and the first failing column
  assign event_dot = dot_valid && dot_overflow;
  assign event_pivot = dot_valid && (dot_kind == KIND_D)
                     && (dot_word[AMV_FP_SIGN_BIT] || dot_word[AMV_FP_ZERO_BIT]);
  assign event_prod = prod_valid && (prod_kind == KIND_W) && (|prod_overflow);
  assign event_recip = recip_valid && recip_overflow;
  assign event_mul = mul_valid && mul_overflow;

  always @(*) begin
    event_any = 1'b0;
    event_column = {COL_W{1'b1}};
    if (event_dot || event_pivot) begin
      event_any = 1'b1;
      event_column = dot_column;
    end
    if (event_prod && (!event_any || (prod_column + 1'b1 < event_column))) begin
      event_any = 1'b1;
      event_column = prod_column + 1'b1;
    end
    if (event_recip && (!event_any || (recip_column < event_column))) begin
      event_any = 1'b1;
      event_column = recip_column;
    end
    if (event_mul && (!event_any || (mul_column < event_column))) begin
      event_any = 1'b1;
      event_column = mul_column;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_pivot <= 1'b0;
      fail_overflow <= 1'b0;
      fail_column <= {COL_W{1'b0}};
    end else if (start && !busy) begin
      fail_pivot <= 1'b0;
      fail_overflow <= 1'b0;
      fail_column <= {COL_W{1'b0}};
    end else begin
      if (event_pivot) begin
        fail_pivot <= 1'b1;
      end
      if (event_dot || event_prod || event_recip || event_mul) begin
        fail_overflow <= 1'b1;
      end
      if (event_any && (!(fail_pivot || fail_overflow) || (event_column < fail_column))) begin
        fail_column <= event_column;
      end
    end
  end

  // The product and reciprocal paths steer by column, parity and kind alone
  wire unused_tags;
  assign unused_tags = ^{prod_tag[TAG_W-COL_W-1:4], prod_tag[2], recip_tag[TAG_W-COL_W-1:0]};

endmodule
