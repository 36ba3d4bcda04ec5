// Cover point binds

bind slr_pdiv slr_cov_pdiv u_cov (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_take    (i_in_valid && o_in_ready),
    .i_w_thresh(i_w_thresh),
    .i_in      (i_in)
);

bind slr_tcache_foot slr_cov_tcache_foot u_cov (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_leave    (o_valid && i_ready),
    .i_chroma   (chroma_r),
    .i_odd_width(width_r[0]),
    .i_plane_w  (plane_w_r[LSIZE_W-1:0]),
    .i_tap      (o_tap)
);

bind slr_tcache_pass slr_cov_tcache_pass u_cov (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_take    (take),
    .i_in_valid(i_valid),
    .i_valid   (valid_r),
    .i_ready   (i_ready),
    .i_last    (remain_nxt == '0),
    .i_tap_need(tap_need_r),
    .i_tap_high(tap_high_r),
    .i_tap_bank(tap_bank_r)
);

bind slr_tcache_tags slr_cov_tcache_tags u_cov (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_park (o_park)
);

bind slr_sched slr_cov_sched u_cov (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_glb         (i_glb),
    .i_pose        (i_pose),
    .i_bind        (i_bind),
    .i_pose_pending(i_pose_pending),
    .i_pose_flip   (o_pose_flip),
    .i_slot_valid  (o_slot_valid),
    .i_slot_ready  (i_slot_ready),
    .i_slot        (o_slot),
    .i_skip        (skip != '0)
);

bind slr_csr_pose slr_cov_csr_pose u_cov (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_write  (wr_hit),
    .i_pending(o_pending),
    .i_flip   (i_flip)
);

bind slr_top slr_cov_ctx_reset u_cov (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_drain  (ctx_drain),
    .i_out_cnt(u_axi_rd.out_cnt_r),
    .i_retire (u_axi_rd.retire),
    .i_rsp_ctx(u_axi_rd.rsp_ctx)
);

bind slr_out_disp slr_cov_out_disp u_cov (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_underrun(o_underrun_evt)
);

bind slr_fault slr_cov_fault u_cov (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_expired(wd_expired)
);
