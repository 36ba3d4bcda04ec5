// placeholder until the unit lands

module slr_tcache
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  bind_set_t                           i_bind,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic                                i_in_valid,
  output logic                                o_in_ready,
  input  pdiv_out_t                           i_in,
  output logic                                o_out_valid,
  input  logic                                i_out_ready,
  output tex_out_t                            o_out,
  output logic                                o_rd_req_valid,
  input  logic                                i_rd_req_ready,
  output rd_req_t                             o_rd_req,
  input  logic                                i_rd_rsp_valid,
  output logic                                o_rd_rsp_ready,
  input  rd_rsp_t                             i_rd_rsp,
  input  logic [NUM_CTX-1:0]                  i_ctx_rd_ok,
  input  logic [NUM_CTX-1:0]                  i_ctx_halted,
  input  logic [NUM_CTX-1:0]                  i_ctx_clear,
  output logic [NUM_CTX-1:0]                  o_ctx_busy
);

  assign o_in_ready = '0;
  assign o_out_valid = '0;
  assign o_out = '0;
  assign o_rd_req_valid = '0;
  assign o_rd_req = '0;
  assign o_rd_rsp_ready = '0;
  assign o_ctx_busy = '0;

endmodule
