// Scheduler properties bound into the slice scheduler

// The bound covers a tile of 24 groups and two row pairs of 14 groups, the
// largest units of the unit test panels, which are at most 80 pixels wide.

bind slr_sched slr_sched_props #(
    .GRANT_BOUND(56)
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
