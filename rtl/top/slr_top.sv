// Sylvite-LSR top level

module slr_top
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // APB4 slave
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

  // AXI4 read master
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

  // AXI4 write master
  output logic                                o_awvalid,
  input  logic                                i_awready,
  output logic [ADDR_W-1:0]                   o_awaddr,
  output logic [AXI_ID_W-1:0]                 o_awid,
  output logic [7:0]                          o_awlen,
  output logic [2:0]                          o_awsize,
  output logic [1:0]                          o_awburst,
  output logic [2:0]                          o_awprot,
  output logic [3:0]                          o_awcache,
  output logic [SID_W-1:0]                    o_awuser,
  output logic                                o_wvalid,
  input  logic                                i_wready,
  output logic [AXI_DATA_W-1:0]               o_wdata,
  output logic [AXI_STRB_W-1:0]               o_wstrb,
  output logic                                o_wlast,
  input  logic                                i_bvalid,
  output logic                                o_bready,
  input  logic [AXI_ID_W-1:0]                 i_bid,
  input  logic [1:0]                          i_bresp,

  // AXI4-Stream display outputs
  output logic [NUM_EYES-1:0]                 o_disp_tvalid,
  input  logic [NUM_EYES-1:0]                 i_disp_tready,
  output logic [NUM_EYES-1:0][AXIS_DATA_W-1:0] o_disp_tdata,
  output logic [NUM_EYES-1:0]                 o_disp_tuser,
  output logic [NUM_EYES-1:0]                 o_disp_tlast,

  // interrupts
  output logic [NUM_CTX-1:0]                  o_ctx_irq,
  output logic                                o_irq
);

  localparam int NUM_RD_CLIENTS = 3;

  // configuration
  glb_cfg_t                          glb;
  ctx_cfg_t [NUM_CTX-1:0]            ctx_cfg;
  ring_cfg_t [NUM_CTX-1:0]           ring_cfg;
  logic [NUM_CTX-1:0]                doorbell;
  bind_set_t                         bind_cfg;
  logic [NUM_EYES-1:0]               bind_bank;
  logic [NUM_EYES-1:0]               bind_pending;
  logic [NUM_EYES-1:0]               bind_flip;
  pose_set_t                         pose;
  logic [NUM_EYES-1:0]               pose_bank;
  logic [NUM_EYES-1:0]               pose_pending;
  logic [NUM_EYES-1:0]               pose_flip;
  logic [NUM_EYES-1:0]               capture;
  logic [NUM_EYES-1:0][CAPTURE_W-1:0] capture_bank;
  logic [NUM_EYES-1:0][NUM_CAPTURE-1:0] capture_busy;
  owner_t [NUM_SLOTS_BIND-1:0]       slot_owner;

  // context state
  logic [NUM_CTX-1:0]                ctx_reset_req;
  logic [NUM_CTX-1:0]                ctx_halted;
  logic [NUM_CTX-1:0]                ctx_drain;
  logic [NUM_CTX-1:0]                ctx_clear;
  logic [NUM_CTX-1:0]                reset_busy;
  logic [NUM_CTX-1:0]                reset_done_evt;
  fault_info_t [NUM_CTX-1:0]         fault_info;
  logic [NUM_CTX-1:0]                fault_evt;
  logic [NUM_CTX-1:0]                sched_ctx_busy;
  logic [NUM_CTX-1:0]                tcache_ctx_busy;
  logic [NUM_CTX-1:0]                rd_ctx_busy;
  logic [NUM_CTX-1:0]                rd_ctx_ok;
  logic [NUM_CTX-1:0]                rd_ctx_progress;
  logic [NUM_CTX-1:0]                wr_ctx_busy;
  logic [NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] stage_free;

  // jobs
  job_t [NUM_CTX-1:0]                job;
  logic [NUM_CTX-1:0]                job_done;
  logic [NUM_CTX-1:0]                job_done_evt;
  logic [NUM_CTX-1:0]                job_progress;
  logic [NUM_CTX-1:0][15:0]          ring_cons;
  logic [NUM_CTX-1:0]                job_running;

  // errors
  logic                              rd_err_valid;
  bus_err_t                          rd_err;
  logic                              wr_err_valid;
  bus_err_t                          wr_err;
  logic                              desc_err_valid;
  desc_err_t                         desc_err;

  // display progress
  logic [NUM_EYES-1:0][15:0]         lines_consumed;
  logic [NUM_EYES-1:0]               quad_taken;
  logic [NUM_EYES-1:0]               lead_low;
  logic [NUM_EYES-1:0]               underrun_evt;
  logic [NUM_EYES-1:0]               frame_done_evt;
  logic                              rd_idle;
  logic                              wr_idle;

  // mesh prefetch
  logic                              pf_valid;
  logic                              pf_ready;
  pf_req_t                           pf_req;
  logic [NUM_EYES-1:0]               pf_done;
  logic                              vtx_valid;
  logic                              vtx_ready;
  vtx_req_t                          vtx_req;
  logic                              vtx_done;
  logic [VTX_ENTRY_W-1:0]            vtx_done_entry;
  logic                              vtx_used;
  logic [VTX_ENTRY_W-1:0]            vtx_used_entry;

  // slot pipeline
  logic                              slot_valid;
  logic                              slot_ready;
  slot_t                             slot;
  logic                              mesh_valid;
  logic                              mesh_ready;
  mesh_out_t                         mesh_out;
  logic                              xform_valid;
  logic                              xform_ready;
  xform_out_t                        xform_out;
  logic                              pdiv_valid;
  logic                              pdiv_ready;
  pdiv_out_t                         pdiv_out;
  logic                              tex_valid;
  logic                              tex_ready;
  tex_out_t                          tex_out;
  logic [NUM_EYES-1:0]               rt_valid;
  logic [NUM_EYES-1:0]               rt_ready;
  rt_quad_t                          rt_quad;
  logic                              be_valid;
  logic                              be_ready;
  be_quad_t                          be_quad;
  logic                              retire_valid;
  slot_t                             retire;
  logic [NUM_EYES-1:0]               rows_valid;
  logic [NUM_EYES-1:0]               rows_ready;
  sharp_out_t [NUM_EYES-1:0]         rows;

  // read clients
  logic [NUM_RD_CLIENTS-1:0]         rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0]         rd_req_ready;
  rd_req_t [NUM_RD_CLIENTS-1:0]      rd_req;
  logic [NUM_RD_CLIENTS-1:0]         rd_rsp_valid;
  logic [NUM_RD_CLIENTS-1:0]         rd_rsp_ready;
  rd_rsp_t                           rd_rsp;

  // lead floor and surface-key sweep
  logic [NUM_CTX-1:0]                ctx_limited;
  logic [NUM_CTX-1:0]                ctx_held;
  logic [NUM_CTX-1:0]                ctx_bucket_held;
  logic                              sweep_valid;
  logic [7:0]                        sweep_key;
  logic                              sweep_ready;
  logic                              sweep_done;

  // best-effort pass charge
  logic                              be_pass_valid;
  logic [CTX_W-1:0]                  be_pass_ctx;

  // registers
  slr_csr u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_glb            (glb),
    .o_ctx_cfg        (ctx_cfg),
    .o_ring           (ring_cfg),
    .o_doorbell       (doorbell),
    .o_bind           (bind_cfg),
    .o_bind_bank      (bind_bank),
    .o_bind_pending   (bind_pending),
    .i_bind_flip      (bind_flip),
    .o_pose           (pose),
    .o_pose_bank      (pose_bank),
    .o_pose_pending   (pose_pending),
    .i_pose_flip      (pose_flip),
    .i_capture        (capture),
    .i_capture_bank   (capture_bank),
    .i_capture_busy   (capture_busy),
    .o_sweep_valid    (sweep_valid),
    .o_sweep_key      (sweep_key),
    .i_sweep_ready    (sweep_ready),
    .i_sweep_done     (sweep_done),
    .o_slot_owner     (slot_owner),
    .o_ctx_reset_req  (ctx_reset_req),
    .i_ctx_clear      (ctx_clear),
    .i_ctx_halted     (ctx_halted),
    .i_fault_info     (fault_info),
    .i_fault_evt      (fault_evt),
    .i_ring_cons      (ring_cons),
    .i_job_running    (job_running),
    .i_reset_busy     (reset_busy),
    .i_job_done_evt   (job_done_evt),
    .i_reset_done_evt (reset_done_evt),
    .i_underrun_evt   (underrun_evt),
    .i_frame_done_evt (frame_done_evt),
    .i_idle           (rd_idle && wr_idle),
    .o_ctx_irq        (o_ctx_irq),
    .o_irq            (o_irq)
  );

  // descriptor rings and context reset
  slr_ctxq u_ctxq (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ctx_cfg        (ctx_cfg),
    .i_ring           (ring_cfg),
    .i_doorbell       (doorbell),
    .i_width          (glb.width),
    .o_rd_req_valid   (rd_req_valid[RD_CLIENT_CTXQ]),
    .i_rd_req_ready   (rd_req_ready[RD_CLIENT_CTXQ]),
    .o_rd_req         (rd_req[RD_CLIENT_CTXQ]),
    .i_rd_rsp_valid   (rd_rsp_valid[RD_CLIENT_CTXQ]),
    .o_rd_rsp_ready   (rd_rsp_ready[RD_CLIENT_CTXQ]),
    .i_rd_rsp         (rd_rsp),
    .o_job            (job),
    .i_job_done       (job_done),
    .o_job_running    (job_running),
    .o_ring_cons      (ring_cons),
    .o_job_done_evt   (job_done_evt),
    .o_desc_err_valid (desc_err_valid),
    .o_desc_err       (desc_err),
    .i_ctx_reset_req  (ctx_reset_req),
    .i_ctx_halted     (ctx_halted),
    .i_sched_busy     (sched_ctx_busy),
    .i_tcache_busy    (tcache_ctx_busy),
    .i_rd_busy        (rd_ctx_busy),
    .i_wr_busy        (wr_ctx_busy),
    .o_ctx_drain      (ctx_drain),
    .o_ctx_clear      (ctx_clear),
    .o_reset_busy     (reset_busy),
    .o_reset_done_evt (reset_done_evt)
  );

  // slice scheduler and quad walker
  slr_sched u_sched (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_ctx_cfg        (ctx_cfg),
    .i_pose           (pose),
    .i_pose_bank      (pose_bank),
    .i_pose_pending   (pose_pending),
    .o_pose_flip      (pose_flip),
    .i_bind           (bind_cfg),
    .i_bind_bank      (bind_bank),
    .i_bind_pending   (bind_pending),
    .o_bind_flip      (bind_flip),
    .o_capture        (capture),
    .o_capture_bank   (capture_bank),
    .o_capture_busy   (capture_busy),
    .i_slot_owner     (slot_owner),
    .i_lines_consumed (lines_consumed),
    .i_quad_taken     (quad_taken),
    .o_pf_valid       (pf_valid),
    .i_pf_ready       (pf_ready),
    .o_pf             (pf_req),
    .i_pf_done        (pf_done),
    .o_vtx_valid      (vtx_valid),
    .i_vtx_ready      (vtx_ready),
    .o_vtx            (vtx_req),
    .i_vtx_done       (vtx_done),
    .i_vtx_done_entry (vtx_done_entry),
    .i_vtx_used       (vtx_used),
    .i_vtx_used_entry (vtx_used_entry),
    .o_slot_valid     (slot_valid),
    .i_slot_ready     (slot_ready),
    .o_slot           (slot),
    .i_retire_valid   (retire_valid),
    .i_retire         (retire),
    .i_job            (job),
    .i_ctx_drain      (ctx_drain),
    .i_ctx_halted     (ctx_halted),
    .i_stage_free     (stage_free),
    .i_be_pass_valid  (be_pass_valid),
    .i_be_pass_ctx    (be_pass_ctx),
    .o_ctx_busy       (sched_ctx_busy)
  );

  // mesh fetch and interpolation
  slr_mesh u_mesh (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_bind           (bind_cfg),
    .i_slot_owner     (slot_owner),
    .i_ctx_halted     (ctx_halted),
    .i_ctx_drain      (ctx_drain),
    .i_pf_valid       (pf_valid),
    .o_pf_ready       (pf_ready),
    .i_pf             (pf_req),
    .o_pf_done        (pf_done),
    .i_vtx_valid      (vtx_valid),
    .o_vtx_ready      (vtx_ready),
    .i_vtx            (vtx_req),
    .o_vtx_done       (vtx_done),
    .o_vtx_done_entry (vtx_done_entry),
    .o_vtx_used       (vtx_used),
    .o_vtx_used_entry (vtx_used_entry),
    .i_slot_valid     (slot_valid),
    .o_slot_ready     (slot_ready),
    .i_slot           (slot),
    .o_out_valid      (mesh_valid),
    .i_out_ready      (mesh_ready),
    .o_out            (mesh_out),
    .o_rd_req_valid   (rd_req_valid[RD_CLIENT_MESH]),
    .i_rd_req_ready   (rd_req_ready[RD_CLIENT_MESH]),
    .o_rd_req         (rd_req[RD_CLIENT_MESH]),
    .i_rd_rsp_valid   (rd_rsp_valid[RD_CLIENT_MESH]),
    .o_rd_rsp_ready   (rd_rsp_ready[RD_CLIENT_MESH]),
    .i_rd_rsp         (rd_rsp)
  );

  // homography
  slr_xform u_xform (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_pose           (pose),
    .i_in_valid       (mesh_valid),
    .o_in_ready       (mesh_ready),
    .i_in             (mesh_out),
    .o_out_valid      (xform_valid),
    .i_out_ready      (xform_ready),
    .o_out            (xform_out)
  );

  // perspective divide
  slr_pdiv u_pdiv (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_w_thresh       (glb.w_thresh),
    .i_in_valid       (xform_valid),
    .o_in_ready       (xform_ready),
    .i_in             (xform_out),
    .o_out_valid      (pdiv_valid),
    .i_out_ready      (pdiv_ready),
    .o_out            (pdiv_out)
  );

  // texel cache
  slr_tcache u_tcache (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_bind           (bind_cfg),
    .i_ctx_cfg        (ctx_cfg),
    .i_in_valid       (pdiv_valid),
    .o_in_ready       (pdiv_ready),
    .i_in             (pdiv_out),
    .o_out_valid      (tex_valid),
    .i_out_ready      (tex_ready),
    .o_out            (tex_out),
    .o_rd_req_valid   (rd_req_valid[RD_CLIENT_TCACHE]),
    .i_rd_req_ready   (rd_req_ready[RD_CLIENT_TCACHE]),
    .o_rd_req         (rd_req[RD_CLIENT_TCACHE]),
    .i_rd_rsp_valid   (rd_rsp_valid[RD_CLIENT_TCACHE]),
    .o_rd_rsp_ready   (rd_rsp_ready[RD_CLIENT_TCACHE]),
    .i_rd_rsp         (rd_rsp),
    .i_ctx_rd_ok      (rd_ctx_ok),
    .i_ctx_halted     (ctx_halted),
    .i_ctx_clear      (ctx_clear),
    .o_ctx_busy       (tcache_ctx_busy),
    .i_lead_low       (lead_low),
    .i_ctx_limited    (ctx_limited),
    .i_ctx_held       (ctx_held),
    .i_ctx_bucket_held(ctx_bucket_held),
    .i_sweep_valid    (sweep_valid),
    .i_sweep_key      (sweep_key),
    .o_sweep_ready    (sweep_ready),
    .o_sweep_done     (sweep_done),
    .o_be_pass_valid  (be_pass_valid),
    .o_be_pass_ctx    (be_pass_ctx)
  );

  // AXI read master
  slr_axi_rd u_axi_rd (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_ctx_cfg        (ctx_cfg),
    .i_ctx_halted     (ctx_halted),
    .i_req_valid      (rd_req_valid),
    .o_req_ready      (rd_req_ready),
    .i_req            (rd_req),
    .o_rsp_valid      (rd_rsp_valid),
    .i_rsp_ready      (rd_rsp_ready),
    .o_rsp            (rd_rsp),
    .o_arvalid        (o_arvalid),
    .i_arready        (i_arready),
    .o_araddr         (o_araddr),
    .o_arid           (o_arid),
    .o_arlen          (o_arlen),
    .o_arsize         (o_arsize),
    .o_arburst        (o_arburst),
    .o_arprot         (o_arprot),
    .o_arcache        (o_arcache),
    .o_aruser         (o_aruser),
    .i_rvalid         (i_rvalid),
    .o_rready         (o_rready),
    .i_rdata          (i_rdata),
    .i_rid            (i_rid),
    .i_rresp          (i_rresp),
    .i_rlast          (i_rlast),
    .o_ctx_rd_ok      (rd_ctx_ok),
    .o_ctx_busy       (rd_ctx_busy),
    .o_ctx_progress   (rd_ctx_progress),
    .o_ctx_limited    (ctx_limited),
    .o_ctx_held       (ctx_held),
    .o_ctx_bucket_held(ctx_bucket_held),
    .o_err_valid      (rd_err_valid),
    .o_err            (rd_err),
    .o_idle           (rd_idle)
  );

  // filter and composite
  slr_filt u_filt (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_bind           (bind_cfg),
    .i_ctx_cfg        (ctx_cfg),
    .i_in_valid       (tex_valid),
    .o_in_ready       (tex_ready),
    .i_in             (tex_out),
    .o_rt_valid       (rt_valid),
    .i_rt_ready       (rt_ready),
    .o_rt             (rt_quad),
    .o_be_valid       (be_valid),
    .i_be_ready       (be_ready),
    .o_be             (be_quad),
    .o_retire_valid   (retire_valid),
    .o_retire         (retire)
  );

  // sharpen, one per eye
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_sharp
    slr_sharp u_sharp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (glb.sharp[e]),
      .i_width        (glb.width),
      .i_height       (glb.height),
      .i_in_valid     (rt_valid[e]),
      .o_in_ready     (rt_ready[e]),
      .i_in           (rt_quad),
      .o_out_valid    (rows_valid[e]),
      .i_out_ready    (rows_ready[e]),
      .o_out          (rows[e])
    );
  end

  // display outputs and writeback
  slr_out u_out (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_ctx_cfg        (ctx_cfg),
    .i_job            (job),
    .i_ctx_halted     (ctx_halted),
    .i_rows_valid     (rows_valid),
    .o_rows_ready     (rows_ready),
    .i_rows           (rows),
    .i_be_valid       (be_valid),
    .o_be_ready       (be_ready),
    .i_be             (be_quad),
    .o_disp_tvalid    (o_disp_tvalid),
    .i_disp_tready    (i_disp_tready),
    .o_disp_tdata     (o_disp_tdata),
    .o_disp_tuser     (o_disp_tuser),
    .o_disp_tlast     (o_disp_tlast),
    .o_awvalid        (o_awvalid),
    .i_awready        (i_awready),
    .o_awaddr         (o_awaddr),
    .o_awid           (o_awid),
    .o_awlen          (o_awlen),
    .o_awsize         (o_awsize),
    .o_awburst        (o_awburst),
    .o_awprot         (o_awprot),
    .o_awcache        (o_awcache),
    .o_awuser         (o_awuser),
    .o_wvalid         (o_wvalid),
    .i_wready         (i_wready),
    .o_wdata          (o_wdata),
    .o_wstrb          (o_wstrb),
    .o_wlast          (o_wlast),
    .i_bvalid         (i_bvalid),
    .o_bready         (o_bready),
    .i_bid            (i_bid),
    .i_bresp          (i_bresp),
    .o_lines_consumed (lines_consumed),
    .o_quad_taken     (quad_taken),
    .o_underrun_evt   (underrun_evt),
    .o_frame_done_evt (frame_done_evt),
    .o_lead_low       (lead_low),
    .o_job_done       (job_done),
    .o_job_progress   (job_progress),
    .o_ctx_busy       (wr_ctx_busy),
    .o_stage_free     (stage_free),
    .o_err_valid      (wr_err_valid),
    .o_err            (wr_err),
    .o_idle           (wr_idle)
  );

  // fault capture and containment
  slr_fault u_fault (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_glb            (glb),
    .i_ctx_cfg        (ctx_cfg),
    .i_rd_err_valid   (rd_err_valid),
    .i_rd_err         (rd_err),
    .i_wr_err_valid   (wr_err_valid),
    .i_wr_err         (wr_err),
    .i_desc_err_valid (desc_err_valid),
    .i_desc_err       (desc_err),
    .i_rd_busy        (rd_ctx_busy),
    .i_rd_progress    (rd_ctx_progress),
    .i_job_running    (job_running),
    .i_job_progress   (job_progress),
    .i_ctx_clear      (ctx_clear),
    .o_ctx_halted     (ctx_halted),
    .o_fault_info     (fault_info),
    .o_fault_evt      (fault_evt)
  );

endmodule
