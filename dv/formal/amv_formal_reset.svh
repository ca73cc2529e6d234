// Formal harness reset

`ifndef AMV_FORMAL_RESET_SVH
`define AMV_FORMAL_RESET_SVH

// Start in reset. The harness's clk and rst_n are used, and started is set from the second cycle.
`define AMV_FORMAL_START_IN_RESET \
  logic started = 1'b0; \
  always_ff @(posedge clk) started <= 1'b1; \
  always_comb begin \
    if (!started) assume (!rst_n); \
  end

// Start in reset, then run without a further reset
`define AMV_FORMAL_RESET_ONCE \
  `AMV_FORMAL_START_IN_RESET \
  always_comb begin \
    if (started) assume (rst_n); \
  end

`endif
