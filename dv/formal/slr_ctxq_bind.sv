// Context reset properties bound into the descriptor rings

bind slr_ctxq slr_ctxq_props u_ctxq_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ctx_reset_req(i_ctx_reset_req),
    .i_sched_busy   (i_sched_busy),
    .i_tcache_busy  (i_tcache_busy),
    .i_rd_busy      (i_rd_busy),
    .i_wr_busy      (i_wr_busy),
    .o_rd_req_valid (o_rd_req_valid),
    .i_rd_req_ready (i_rd_req_ready),
    .o_rd_req       (o_rd_req),
    .i_rd_rsp_valid (i_rd_rsp_valid),
    .i_rd_rsp       (i_rd_rsp),
    .o_reset_busy   (o_reset_busy)
);
