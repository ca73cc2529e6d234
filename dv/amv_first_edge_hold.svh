// First edge assertion hold

`ifndef AMV_FIRST_EDGE_HOLD_SVH
`define AMV_FIRST_EDGE_HOLD_SVH

// Hold every assertion off from time zero until the first edge of both clocks has passed, and
// take the reset steps before those edges. The design starts from a random state, and a reset
// synchronizer that starts low gives the flops behind it no falling edge, so they keep their
// random state up to the first edge of their own clock, where silicon holds them reset from
// power-up. The hold ends 0.4 ns after the later of the two edges, before the second edge of
// either clock. A testbench with one clock names it twice.
`define AMV_FIRST_EDGE_HOLD(first_clock, second_clock, reset_steps) \
  initial begin \
    $assertoff; \
    reset_steps \
    fork \
      @(posedge first_clock); \
      @(posedge second_clock); \
    join \
    #0.4; \
    $asserton; \
  end

`endif
