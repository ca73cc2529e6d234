// Reset as the block takes it

`ifndef AMV_RESET_TAKEN_SVH
`define AMV_RESET_TAKEN_SVH

// Model a reset input as the block applies it: sampled on its own clock through two registers when
// it falls, cleared by por_n. The release is left to the input, as the ports open only after the
// block's own synchronizer anyway. The testbench declares por_n and the output taken_rst_n.
`define AMV_RESET_TAKEN(clock, reset_in, taken_rst_n, stages) \
  logic [1:0] stages = 2'b00; \
  always @(posedge clock or negedge por_n) begin \
    if (!por_n) stages <= 2'b00; \
    else stages <= {stages[0], reset_in}; \
  end \
  assign taken_rst_n = stages[1] | reset_in;

`endif
