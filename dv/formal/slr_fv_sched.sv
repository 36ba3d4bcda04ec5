// Scheduler grant proof harness

module slr_fv_sched
  import slr_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int HEIGHT = 4
) (
    input logic                                       i_clk,
    input glb_cfg_t                                   i_glb,
    input ctx_cfg_t  [       NUM_CTX-1:0]             i_ctx_cfg,
    input pose_set_t                                  i_pose,
    input logic      [      NUM_EYES-1:0]             i_pose_bank,
    input logic      [      NUM_EYES-1:0]             i_pose_pending,
    input bind_set_t                                  i_bind,
    input logic      [      NUM_EYES-1:0]             i_bind_bank,
    input logic      [      NUM_EYES-1:0]             i_bind_pending,
    input owner_t    [NUM_SLOTS_BIND-1:0]             i_slot_owner,
    input logic      [      NUM_EYES-1:0][      15:0] i_lines_consumed,
    input logic      [      NUM_EYES-1:0]             i_quad_taken,
    input logic                                       i_pf_ready,
    input logic                                       i_slot_ready,
    input logic      [      NUM_EYES-1:0]             i_pf_done,
    input logic                                       i_retire_valid,
    input slot_t                                      i_retire,
    input job_t      [       NUM_CTX-1:0]             i_job,
    input logic      [       NUM_CTX-1:0]             i_ctx_drain,
    input logic      [       NUM_CTX-1:0]             i_ctx_halted,
    input logic      [       NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] i_stage_free,
    input logic                                       i_be_pass_valid,
    input logic      [         CTX_W-1:0]             i_be_pass_ctx,
    input logic                                       i_vtx_ready,
    input logic                                       i_vtx_done,
    input logic      [     VTX_ENTRY_W-1:0]           i_vtx_done_entry,
    input logic                                       i_vtx_used,
    input logic      [     VTX_ENTRY_W-1:0]           i_vtx_used_entry
);

  logic                                       rst_n_r = 1'b0;
  logic      [      NUM_EYES-1:0]             pose_flip;
  logic      [      NUM_EYES-1:0]             bind_flip;
  logic      [      NUM_EYES-1:0]             capture;
  logic      [      NUM_EYES-1:0][CAPTURE_W-1:0] capture_bank;
  logic      [      NUM_EYES-1:0][NUM_CAPTURE-1:0] capture_busy;
  logic                                       pf_valid;
  pf_req_t                                    pf;
  logic                                       slot_valid;
  slot_t                                      slot;
  logic      [       NUM_CTX-1:0]             ctx_busy;
  logic                                       vtx_valid;
  vtx_req_t                                   vtx;

  // hold reset for the first cycle only
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  slr_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_glb           (i_glb),
      .i_ctx_cfg       (i_ctx_cfg),
      .i_pose          (i_pose),
      .i_pose_bank     (i_pose_bank),
      .i_pose_pending  (i_pose_pending),
      .o_pose_flip     (pose_flip),
      .i_bind          (i_bind),
      .i_bind_bank     (i_bind_bank),
      .i_bind_pending  (i_bind_pending),
      .o_bind_flip     (bind_flip),
      .o_capture       (capture),
      .o_capture_bank  (capture_bank),
      .o_capture_busy  (capture_busy),
      .i_slot_owner    (i_slot_owner),
      .i_lines_consumed(i_lines_consumed),
      .i_quad_taken    (i_quad_taken),
      .o_pf_valid      (pf_valid),
      .i_pf_ready      (i_pf_ready),
      .o_pf            (pf),
      .i_pf_done       (i_pf_done),
      .o_vtx_valid     (vtx_valid),
      .i_vtx_ready     (i_vtx_ready),
      .o_vtx           (vtx),
      .i_vtx_done      (i_vtx_done),
      .i_vtx_done_entry(i_vtx_done_entry),
      .i_vtx_used      (i_vtx_used),
      .i_vtx_used_entry(i_vtx_used_entry),
      .o_slot_valid    (slot_valid),
      .i_slot_ready    (i_slot_ready),
      .o_slot          (slot),
      .i_retire_valid  (i_retire_valid),
      .i_retire        (i_retire),
      .i_job           (i_job),
      .i_ctx_drain     (i_ctx_drain),
      .i_ctx_halted    (i_ctx_halted),
      .i_stage_free    (i_stage_free),
      .i_be_pass_valid (i_be_pass_valid),
      .i_be_pass_ctx   (i_be_pass_ctx),
      .o_ctx_busy      (ctx_busy)
  );

  // Answer only a tile that was asked for, and report no slot leaving the
  // mesh stage, so no entry is reused within the depth of the check. The
  // harness follows the requests itself, because the proof reads no
  // signal inside the scheduler.
  logic [NUM_VTX_TILES-1:0] vtx_asked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      vtx_asked_r <= '0;
    end else begin
      for (int k = 0; k < NUM_VTX_TILES; k++) begin
        if (vtx_valid && i_vtx_ready && (vtx.entry == VTX_ENTRY_W'(k))) begin
          vtx_asked_r[k] <= 1'b1;
        end else if (i_vtx_done && (i_vtx_done_entry == VTX_ENTRY_W'(k))) begin
          vtx_asked_r[k] <= 1'b0;
        end
      end
    end
  end

  logic vtx_done_asked;

  assign vtx_done_asked = !i_vtx_done || vtx_asked_r[i_vtx_done_entry];

  m_vtx_done_asked :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) vtx_done_asked);
  m_vtx_used_none :
  assume property (@(posedge i_clk) !i_vtx_used);

  // hold the configuration still on a small panel
  glb_cfg_t             glb_r;
  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg_r;

  always_ff @(posedge i_clk) begin
    glb_r <= i_glb;
    ctx_cfg_r <= i_ctx_cfg;
  end

  m_cfg_still :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      (i_glb == glb_r) && (i_ctx_cfg == ctx_cfg_r));
  m_small_panel :
  assume property (@(posedge i_clk)
      (int'(i_glb.width) == WIDTH) && (int'(i_glb.height) == HEIGHT));

  // Give jobs to two contexts only, hold the quantum still, and commit no
  // pose or binding. The wait is counted only while the eye may start, so a
  // pending commit would only stop the count.
  m_two_jobs :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      (i_job[NUM_CTX-1:2] == '0) && (i_glb.be_quantum == 16'd64));
  // Keep every job's scaled image at least one quad wide and tall, as a
  // panel of 16 or more pixels gives at every scale. A narrower image
  // underflows the walker's last-quad count.
  logic jobs_fit;

  always_comb begin
    jobs_fit = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (((i_glb.width >> i_job[c].scale) < 2) || ((i_glb.height >> i_job[c].scale) < 2)) begin
        jobs_fit = 1'b0;
      end
    end
  end

  m_jobs_fit :
  assume property (@(posedge i_clk) jobs_fit);

  // hold a job's descriptor while the job stays valid
  job_t [NUM_CTX-1:0] job_r;
  logic               jobs_stable;

  always_ff @(posedge i_clk) begin
    job_r <= i_job;
  end

  always_comb begin
    jobs_stable = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (job_r[c].valid && i_job[c].valid && (job_r[c] != i_job[c])) begin
        jobs_stable = 1'b0;
      end
    end
  end

  m_jobs_stable :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) jobs_stable);
  m_no_commit :
  assume property (@(posedge i_clk) (i_pose_pending == '0) && (i_bind_pending == '0));

  // answer a prefetch only after it is sent
  logic [NUM_EYES-1:0] pf_owed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      pf_owed_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        if (pf_valid && i_pf_ready && (pf.eye == e[0])) begin
          pf_owed_r[e] <= 1'b1;
        end else if (i_pf_done[e]) begin
          pf_owed_r[e] <= 1'b0;
        end
      end
    end
  end

  m_pf_owed :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) (i_pf_done & ~pf_owed_r) == '0);

endmodule
