// Read ID properties bound at the proof size

// Requests name contexts 0 and 1 only, so a ready head read of either
// waits behind at most one read of the other.

bind slr_axi_rd slr_axi_rd_id_props #(
    .LIST_CNT_W(LIST_CNT_W),
    .LIST_DEPTH(ID_LIST_DEPTH),
    .SEND_BOUND(1)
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
