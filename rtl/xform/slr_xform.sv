// placeholder until the unit lands

module slr_xform
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  pose_set_t                           i_pose,
  input  logic                                i_in_valid,
  output logic                                o_in_ready,
  input  mesh_out_t                           i_in,
  output logic                                o_out_valid,
  input  logic                                i_out_ready,
  output xform_out_t                          o_out
);

  assign o_in_ready = '0;
  assign o_out_valid = '0;
  assign o_out = '0;

endmodule
