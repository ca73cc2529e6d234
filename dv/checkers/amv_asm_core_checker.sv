// Assembly core checker
module amv_asm_core_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         asm_start,
    input logic         asm_busy,
    input logic         asm_done,
    input logic         prog_wr_en,
    input logic         col_valid,
    input logic         col_ready,
    input logic [191:0] col_data,
    input logic         data_valid,
    input logic         data_ready,
    input logic         cfg_valid,
    input logic         cfg_ready,
    input logic [ 31:0] cfg_data,
    input logic [ 63:0] pending,
    input logic         mul_wb_valid,
    input logic [  5:0] mul_wb_reg,
    input logic         pack_wb_valid,
    input logic [  5:0] pack_wb_reg,
    input logic         load_wb_valid,
    input logic [  5:0] load_wb_reg
);

  // Hold the record until it is taken
  property p_col_hold;
    @(posedge clk) disable iff (!rst_n) col_valid && !col_ready |=> col_valid && $stable(col_data);
  endproperty
  a_col_hold : assert property (p_col_hold);

  // Write back only registers that wait for a result
  a_mul_pending : assert property (@(posedge clk) disable iff (!rst_n)
      mul_wb_valid |-> pending[mul_wb_reg]);
  a_pack_pending : assert property (@(posedge clk) disable iff (!rst_n)
      pack_wb_valid |-> pending[pack_wb_reg]);
  a_load_pending : assert property (@(posedge clk) disable iff (!rst_n)
      load_wb_valid |-> pending[load_wb_reg]);

  // Never two write-backs to one register in a cycle
  a_one_writer : assert property (@(posedge clk) disable iff (!rst_n)
      !(mul_wb_valid && pack_wb_valid && (mul_wb_reg == pack_wb_reg))
      && !(mul_wb_valid && load_wb_valid && (mul_wb_reg == load_wb_reg))
      && !(pack_wb_valid && load_wb_valid && (pack_wb_reg == load_wb_reg)));

  // Program writes and starts only while idle
  a_prog_idle : assert property (@(posedge clk) disable iff (!rst_n) prog_wr_en |-> !asm_busy);
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n) asm_start |-> !asm_busy);

  // Done ends a run, with nothing left to write back
  a_done : assert property (@(posedge clk) disable iff (!rst_n)
      asm_done |-> !asm_busy && (pending == '0));

  // No transfer offered or taken in reset
  a_reset_quiet : assert property (@(posedge clk) !rst_n |-> !col_valid && !data_ready && !cfg_ready);

  // Find the match count among the configuration words of a problem
  localparam int NPTS_WORD = 6;
  localparam logic [31:0] FP_ZERO = 32'h4000_0000;

  int   cfg_index;
  logic no_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_index <= 0;
      no_match  <= 1'b0;
    end else if (asm_start) begin
      cfg_index <= 0;
      no_match  <= 1'b0;
    end else if (cfg_valid && cfg_ready) begin
      cfg_index <= cfg_index + 1;
      if (cfg_index == NPTS_WORD) no_match <= (cfg_data == FP_ZERO);
    end
  end

  // Problem without a single match assembled to the end
  c_no_match : cover property (@(posedge clk) disable iff (!rst_n) asm_done && no_match);

endmodule
