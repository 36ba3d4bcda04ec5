// placeholder until the unit lands

module slr_pdiv
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic signed [31:0]                  i_w_thresh,
  input  logic                                i_in_valid,
  output logic                                o_in_ready,
  input  xform_out_t                          i_in,
  output logic                                o_out_valid,
  input  logic                                i_out_ready,
  output pdiv_out_t                           o_out
);

  assign o_in_ready = '0;
  assign o_out_valid = '0;
  assign o_out = '0;

endmodule
