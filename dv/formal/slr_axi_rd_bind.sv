// Read routing and ID properties bound into the read master

bind slr_axi_rd slr_axi_rd_props u_rd_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req_valid(i_req_valid),
    .o_req_ready(o_req_ready),
    .i_req      (i_req),
    .o_rsp_valid(o_rsp_valid),
    .i_rsp_ready(i_rsp_ready),
    .o_rsp      (o_rsp),
    .o_idle     (o_idle)
);

bind slr_axi_rd slr_axi_rd_id_props #(
    .LIST_CNT_W(LIST_CNT_W),
    .LIST_DEPTH(ID_LIST_DEPTH)
) u_id_props (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .ctx_cfg_r(ctx_cfg_r),
    .issue    (issue),
    .issue_ctx(issue_ctx),
    .issue_id (issue_id),
    .ar_free  (ar_free),
    .q_valid  (q_valid),
    .bucket_ok(bucket_ok),
    .cap_ok   (cap_ok),
    .id_cnt_r (id_cnt_r),
    .id_ctx_r (id_ctx_r),
    .share_r  (share_r)
);
