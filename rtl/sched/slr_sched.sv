// placeholder until the unit lands

module slr_sched
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  pose_set_t                           i_pose,
  input  logic [NUM_EYES-1:0]                 i_pose_bank,
  input  logic [NUM_EYES-1:0]                 i_pose_pending,
  output logic [NUM_EYES-1:0]                 o_pose_flip,
  input  bind_set_t                           i_bind,
  input  logic [NUM_EYES-1:0]                 i_bind_bank,
  input  logic [NUM_EYES-1:0]                 i_bind_pending,
  output logic [NUM_EYES-1:0]                 o_bind_flip,
  input  owner_t [NUM_SLOTS_BIND-1:0]         i_slot_owner,
  input  logic [NUM_EYES-1:0][15:0]           i_lines_consumed,
  output logic                                o_pf_valid,
  input  logic                                i_pf_ready,
  output pf_req_t                             o_pf,
  input  logic [NUM_EYES-1:0]                 i_pf_done,
  output logic                                o_slot_valid,
  input  logic                                i_slot_ready,
  output slot_t                               o_slot,
  input  logic                                i_retire_valid,
  input  slot_t                               i_retire,
  input  job_t [NUM_CTX-1:0]                  i_job,
  input  logic [NUM_CTX-1:0]                  i_ctx_drain,
  input  logic [NUM_CTX-1:0]                  i_ctx_halted,
  output logic [NUM_CTX-1:0]                  o_ctx_busy
);

  assign o_pose_flip = '0;
  assign o_bind_flip = '0;
  assign o_pf_valid = '0;
  assign o_pf = '0;
  assign o_slot_valid = '0;
  assign o_slot = '0;
  assign o_ctx_busy = '0;

endmodule
