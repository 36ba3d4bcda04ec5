// Scheduler properties bound at the proof size

// Four pixels wide, a row pair is one group and a tile at most two, so
// the bound is a tile, two row pairs and four steps of the walker.

bind slr_sched slr_sched_props #(
    .GRANT_BOUND(8)
) u_sched_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lines_consumed(i_lines_consumed),
    .produced        (produced),
    .rt_ok           (rt_ok),
    .adv             (adv),
    .decide          (decide),
    .rt_pick         (rt_pick),
    .rt_eye          (rt_eye)
);
