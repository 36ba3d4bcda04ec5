// Read routing properties bound into the read master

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
