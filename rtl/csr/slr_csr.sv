// placeholder until the unit lands

module slr_csr
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_psel,
  input  logic                                i_penable,
  input  logic                                i_pwrite,
  input  logic [slr_reg_pkg::APB_ADDR_W-1:0]  i_paddr,
  input  logic [31:0]                         i_pwdata,
  input  logic [3:0]                          i_pstrb,
  input  logic [2:0]                          i_pprot,
  output logic [31:0]                         o_prdata,
  output logic                                o_pready,
  output logic                                o_pslverr,
  output glb_cfg_t                            o_glb,
  output ctx_cfg_t [NUM_CTX-1:0]              o_ctx_cfg,
  output ring_cfg_t [NUM_CTX-1:0]             o_ring,
  output logic [NUM_CTX-1:0]                  o_doorbell,
  output bind_set_t                           o_bind,
  output logic [NUM_EYES-1:0]                 o_bind_bank,
  output logic [NUM_EYES-1:0]                 o_bind_pending,
  input  logic [NUM_EYES-1:0]                 i_bind_flip,
  output pose_set_t                           o_pose,
  output logic [NUM_EYES-1:0]                 o_pose_bank,
  output logic [NUM_EYES-1:0]                 o_pose_pending,
  input  logic [NUM_EYES-1:0]                 i_pose_flip,
  output owner_t [NUM_SLOTS_BIND-1:0]         o_slot_owner,
  output logic [NUM_CTX-1:0]                  o_ctx_reset_req,
  input  logic [NUM_CTX-1:0]                  i_ctx_clear,
  input  logic [NUM_CTX-1:0]                  i_ctx_halted,
  input  fault_info_t [NUM_CTX-1:0]           i_fault_info,
  input  logic [NUM_CTX-1:0]                  i_fault_evt,
  input  logic [NUM_CTX-1:0][15:0]            i_ring_cons,
  input  logic [NUM_CTX-1:0]                  i_job_running,
  input  logic [NUM_CTX-1:0]                  i_reset_busy,
  input  logic [NUM_CTX-1:0]                  i_job_done_evt,
  input  logic [NUM_CTX-1:0]                  i_reset_done_evt,
  input  logic [NUM_EYES-1:0]                 i_underrun_evt,
  input  logic [NUM_EYES-1:0]                 i_frame_done_evt,
  input  logic                                i_idle,
  output logic [NUM_CTX-1:0]                  o_ctx_irq,
  output logic                                o_irq
);

  assign o_prdata = '0;
  assign o_pready = '0;
  assign o_pslverr = '0;
  assign o_glb = '0;
  assign o_ctx_cfg = '0;
  assign o_ring = '0;
  assign o_doorbell = '0;
  assign o_bind = '0;
  assign o_bind_bank = '0;
  assign o_bind_pending = '0;
  assign o_pose = '0;
  assign o_pose_bank = '0;
  assign o_pose_pending = '0;
  assign o_slot_owner = '0;
  assign o_ctx_reset_req = '0;
  assign o_ctx_irq = '0;
  assign o_irq = '0;

endmodule
