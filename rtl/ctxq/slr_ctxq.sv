// placeholder until the unit lands

module slr_ctxq
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  ring_cfg_t [NUM_CTX-1:0]             i_ring,
  input  logic [NUM_CTX-1:0]                  i_doorbell,
  output logic                                o_rd_req_valid,
  input  logic                                i_rd_req_ready,
  output rd_req_t                             o_rd_req,
  input  logic                                i_rd_rsp_valid,
  output logic                                o_rd_rsp_ready,
  input  rd_rsp_t                             i_rd_rsp,
  output job_t [NUM_CTX-1:0]                  o_job,
  input  logic [NUM_CTX-1:0]                  i_job_done,
  output logic [NUM_CTX-1:0]                  o_job_running,
  output logic [NUM_CTX-1:0][15:0]            o_ring_cons,
  output logic [NUM_CTX-1:0]                  o_job_done_evt,
  output logic                                o_desc_err_valid,
  output desc_err_t                           o_desc_err,
  input  logic [NUM_CTX-1:0]                  i_ctx_reset_req,
  input  logic [NUM_CTX-1:0]                  i_ctx_halted,
  input  logic [NUM_CTX-1:0]                  i_sched_busy,
  input  logic [NUM_CTX-1:0]                  i_tcache_busy,
  input  logic [NUM_CTX-1:0]                  i_rd_busy,
  input  logic [NUM_CTX-1:0]                  i_wr_busy,
  output logic [NUM_CTX-1:0]                  o_ctx_drain,
  output logic [NUM_CTX-1:0]                  o_ctx_clear,
  output logic [NUM_CTX-1:0]                  o_reset_busy,
  output logic [NUM_CTX-1:0]                  o_reset_done_evt
);

  assign o_rd_req_valid = '0;
  assign o_rd_req = '0;
  assign o_rd_rsp_ready = '0;
  assign o_job = '0;
  assign o_job_running = '0;
  assign o_ring_cons = '0;
  assign o_job_done_evt = '0;
  assign o_desc_err_valid = '0;
  assign o_desc_err = '0;
  assign o_ctx_drain = '0;
  assign o_ctx_clear = '0;
  assign o_reset_busy = '0;
  assign o_reset_done_evt = '0;

endmodule
