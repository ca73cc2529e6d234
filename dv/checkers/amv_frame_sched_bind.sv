// Frame scheduler checker bind

bind amv_frame_sched amv_frame_sched_checker u_sched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_enable      (ctrl_enable),
    .ctrl_stop        (ctrl_stop),
    .slot_start       (slot_start),
    .ana_start        (ana_start),
    .solve_start      (solve_start),
    .render_start     (render_start),
    .ana_done         (ana_done),
    .solve_done       (solve_done),
    .solve_aborted    (solve_aborted),
    .render_done      (render_done),
    .ana_busy_q       (ana_busy_q),
    .solve_busy_q     (solve_busy_q),
    .render_busy_q    (render_busy_q),
    .solve_pending_q  (solve_pending_q),
    .solve_abandon_q  (solve_abandon_q),
    .solve_bin_set_q  (solve_bin_set_q),
    .render_pending_q (render_pending_q),
    .render_abandon_q (render_abandon_q),
    .bin_set_busy     (bin_set_busy),
    .solve_warp_slot  (solve_warp_slot),
    .render_warp_slot (render_warp_slot),
    .render_warp_valid(render_warp_valid),
    .newest_q         (newest_q),
    .newest_valid_q   (newest_valid_q),
    .r_truncated_q    (r_truncated_q),
    .view_changed     (
        {r_set_q[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_H_LSB+:AMV_IN_SIZE_H_W],
         r_set_q[32*AMV_WORD_IN_SIZE+AMV_IN_SIZE_W_LSB+:AMV_IN_SIZE_W_W]} != solve_view)
);
