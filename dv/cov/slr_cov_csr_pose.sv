// Pose write cover points

module slr_cov_csr_pose (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write,
    input logic i_pending,
    input logic i_flip
);

  // The bank copies the shadow as it stood before the flip cycle, so a write one cycle ahead
  // of the flip is the last one taken and a write in the flip cycle misses that flip.
  c_pose_write_last_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_write && i_pending) && i_flip);

  c_pose_write_flip_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write && i_flip);

endmodule
