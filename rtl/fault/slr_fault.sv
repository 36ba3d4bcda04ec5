// placeholder until the unit lands

module slr_fault
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic                                i_rd_err_valid,
  input  bus_err_t                            i_rd_err,
  input  logic                                i_wr_err_valid,
  input  bus_err_t                            i_wr_err,
  input  logic                                i_desc_err_valid,
  input  desc_err_t                           i_desc_err,
  input  logic [NUM_CTX-1:0]                  i_rd_busy,
  input  logic [NUM_CTX-1:0]                  i_rd_progress,
  input  logic [NUM_CTX-1:0]                  i_job_running,
  input  logic [NUM_CTX-1:0]                  i_job_progress,
  input  logic [NUM_CTX-1:0]                  i_ctx_clear,
  output logic [NUM_CTX-1:0]                  o_ctx_halted,
  output fault_info_t [NUM_CTX-1:0]           o_fault_info,
  output logic [NUM_CTX-1:0]                  o_fault_evt
);

  assign o_ctx_halted = '0;
  assign o_fault_info = '0;
  assign o_fault_evt = '0;

endmodule
