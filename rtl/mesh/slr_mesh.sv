// placeholder until the unit lands

module slr_mesh
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  bind_set_t                           i_bind,
  input  logic                                i_pf_valid,
  output logic                                o_pf_ready,
  input  pf_req_t                             i_pf,
  output logic [NUM_EYES-1:0]                 o_pf_done,
  input  logic                                i_slot_valid,
  output logic                                o_slot_ready,
  input  slot_t                               i_slot,
  output logic                                o_out_valid,
  input  logic                                i_out_ready,
  output mesh_out_t                           o_out,
  output logic                                o_rd_req_valid,
  input  logic                                i_rd_req_ready,
  output rd_req_t                             o_rd_req,
  input  logic                                i_rd_rsp_valid,
  output logic                                o_rd_rsp_ready,
  input  rd_rsp_t                             i_rd_rsp
);

  assign o_pf_ready = '0;
  assign o_pf_done = '0;
  assign o_slot_ready = '0;
  assign o_out_valid = '0;
  assign o_out = '0;
  assign o_rd_req_valid = '0;
  assign o_rd_req = '0;
  assign o_rd_rsp_ready = '0;

endmodule
