// placeholder until the unit lands

module slr_sharp
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  sharp_cfg_t                          i_cfg,
  input  logic [COORD_W-1:0]                  i_width,
  input  logic [COORD_W-1:0]                  i_height,
  input  logic                                i_in_valid,
  output logic                                o_in_ready,
  input  rt_quad_t                            i_in,
  output logic                                o_out_valid,
  input  logic                                i_out_ready,
  output sharp_out_t                          o_out
);

  assign o_in_ready = '0;
  assign o_out_valid = '0;
  assign o_out = '0;

endmodule
