// placeholder until the unit lands

module slr_axi_rd
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic [NUM_CTX-1:0]                  i_ctx_halted,
  input  logic [2:0]                          i_req_valid,
  output logic [2:0]                          o_req_ready,
  input  rd_req_t [2:0]                       i_req,
  output logic [2:0]                          o_rsp_valid,
  input  logic [2:0]                          i_rsp_ready,
  output rd_rsp_t                             o_rsp,
  output logic                                o_arvalid,
  input  logic                                i_arready,
  output logic [ADDR_W-1:0]                   o_araddr,
  output logic [AXI_ID_W-1:0]                 o_arid,
  output logic [7:0]                          o_arlen,
  output logic [2:0]                          o_arsize,
  output logic [1:0]                          o_arburst,
  output logic [2:0]                          o_arprot,
  output logic [3:0]                          o_arcache,
  output logic [SID_W-1:0]                    o_aruser,
  input  logic                                i_rvalid,
  output logic                                o_rready,
  input  logic [AXI_DATA_W-1:0]               i_rdata,
  input  logic [AXI_ID_W-1:0]                 i_rid,
  input  logic [1:0]                          i_rresp,
  input  logic                                i_rlast,
  output logic [NUM_CTX-1:0]                  o_ctx_rd_ok,
  output logic [NUM_CTX-1:0]                  o_ctx_busy,
  output logic [NUM_CTX-1:0]                  o_ctx_progress,
  output logic                                o_err_valid,
  output bus_err_t                            o_err,
  output logic                                o_idle
);

  assign o_req_ready = '0;
  assign o_rsp_valid = '0;
  assign o_rsp = '0;
  assign o_arvalid = '0;
  assign o_araddr = '0;
  assign o_arid = '0;
  assign o_arlen = '0;
  assign o_arsize = '0;
  assign o_arburst = '0;
  assign o_arprot = '0;
  assign o_arcache = '0;
  assign o_aruser = '0;
  assign o_rready = '0;
  assign o_ctx_rd_ok = '0;
  assign o_ctx_busy = '0;
  assign o_ctx_progress = '0;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_idle = '0;

endmodule
