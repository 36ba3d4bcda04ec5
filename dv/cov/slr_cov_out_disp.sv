// Display output cover point

module slr_cov_out_disp (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_underrun
);

  c_underrun_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_underrun);

endmodule
