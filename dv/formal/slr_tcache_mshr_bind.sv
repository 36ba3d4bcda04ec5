// MSHR properties bound into every MSHR instance

bind slr_tcache_mshr slr_tcache_mshr_props #(
    .MSHRS (MSHRS),
    .GROUPS(GROUPS)
) u_mshr_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ctx_halted  (i_ctx_halted),
    .taken         (taken),
    .taken_mshr    (taken_mshr),
    .busy_r        (busy_r),
    .pend0_r       (pend0_r),
    .pend1_r       (pend1_r),
    .info_r        (info_r),
    .pick_valid    (pick_valid),
    .pick          (pick),
    .pick_row      (pick_row),
    .o_rd_req_valid(o_rd_req_valid),
    .i_rd_req_ready(i_rd_req_ready),
    .o_rd_req      (o_rd_req),
    .o_fill_valid  (o_fill_valid),
    .rsp_mshr      (rsp_mshr),
    .rsp_row       (rsp_row),
    .o_done_valid  (o_done_valid)
);
