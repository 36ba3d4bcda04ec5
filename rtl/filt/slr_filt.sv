// placeholder until the unit lands

module slr_filt
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  bind_set_t                           i_bind,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic                                i_in_valid,
  output logic                                o_in_ready,
  input  tex_out_t                            i_in,
  output logic [NUM_EYES-1:0]                 o_rt_valid,
  input  logic [NUM_EYES-1:0]                 i_rt_ready,
  output rt_quad_t                            o_rt,
  output logic                                o_be_valid,
  input  logic                                i_be_ready,
  output be_quad_t                            o_be,
  output logic                                o_retire_valid,
  output slot_t                               o_retire
);

  assign o_in_ready = '0;
  assign o_rt_valid = '0;
  assign o_rt = '0;
  assign o_be_valid = '0;
  assign o_be = '0;
  assign o_retire_valid = '0;
  assign o_retire = '0;

endmodule
