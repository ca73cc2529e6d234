// Arbiter open-burst count

// The open-burst counter of client c follows the checker's model. The checker provides clk,
// rst_n, open_q, OPEN_W and open_model.
a_open_count :
assert property (@(posedge clk) disable iff (!rst_n) int'(open_q[c*OPEN_W+:OPEN_W]) == open_model[c])
else $error("%m: open-burst count of client %0d is %0d, expected %0d", c,
            open_q[c*OPEN_W+:OPEN_W], open_model[c]);
