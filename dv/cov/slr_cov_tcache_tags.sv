// Retry buffer cover point

module slr_cov_tcache_tags (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_park
);

  c_be_retry_park :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_park);

endmodule
