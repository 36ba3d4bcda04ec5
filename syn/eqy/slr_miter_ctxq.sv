// Descriptor queue reset-value miter

module slr_miter_ctxq
  import slr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input ring_cfg_t [NUM_CTX-1:0] i_ring,
    input logic      [NUM_CTX-1:0] i_doorbell,
    input logic      [COORD_W-1:0] i_width,
    input logic                    i_rd_req_ready,
    input logic                    i_rd_rsp_valid,
    input rd_rsp_t                 i_rd_rsp,
    input logic      [NUM_CTX-1:0] i_job_done,
    input logic      [NUM_CTX-1:0] i_ctx_reset_req,
    input logic      [NUM_CTX-1:0] i_ctx_halted,
    input logic      [NUM_CTX-1:0] i_sched_busy,
    input logic      [NUM_CTX-1:0] i_tcache_busy,
    input logic      [NUM_CTX-1:0] i_rd_busy,
    input logic      [NUM_CTX-1:0] i_wr_busy
);

  typedef struct packed {
    logic                     rd_req_valid;
    rd_req_t                  rd_req;
    logic                     rd_rsp_ready;
    job_t [NUM_CTX-1:0]       job;
    logic [NUM_CTX-1:0]       job_running;
    logic [NUM_CTX-1:0][15:0] ring_cons;
    logic [NUM_CTX-1:0]       job_done_evt;
    logic                     desc_err_valid;
    desc_err_t                desc_err;
    logic [NUM_CTX-1:0]       ctx_drain;
    logic [NUM_CTX-1:0]       ctx_clear;
    logic [NUM_CTX-1:0]       reset_busy;
    logic [NUM_CTX-1:0]       reset_done_evt;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic   started_r = 1'b0;

  // both copies under one reset
  slr_ctxq u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_cfg       (i_ctx_cfg),
      .i_ring          (i_ring),
      .i_doorbell      (i_doorbell),
      .i_width         (i_width),
      .o_rd_req_valid  (gold.rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (gold.rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (gold.rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_job           (gold.job),
      .i_job_done      (i_job_done),
      .o_job_running   (gold.job_running),
      .o_ring_cons     (gold.ring_cons),
      .o_job_done_evt  (gold.job_done_evt),
      .o_desc_err_valid(gold.desc_err_valid),
      .o_desc_err      (gold.desc_err),
      .i_ctx_reset_req (i_ctx_reset_req),
      .i_ctx_halted    (i_ctx_halted),
      .i_sched_busy    (i_sched_busy),
      .i_tcache_busy   (i_tcache_busy),
      .i_rd_busy       (i_rd_busy),
      .i_wr_busy       (i_wr_busy),
      .o_ctx_drain     (gold.ctx_drain),
      .o_ctx_clear     (gold.ctx_clear),
      .o_reset_busy    (gold.reset_busy),
      .o_reset_done_evt(gold.reset_done_evt)
  );

  slr_ctxq_gate u_gate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_cfg       (i_ctx_cfg),
      .i_ring          (i_ring),
      .i_doorbell      (i_doorbell),
      .i_width         (i_width),
      .o_rd_req_valid  (gate.rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (gate.rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (gate.rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_job           (gate.job),
      .i_job_done      (i_job_done),
      .o_job_running   (gate.job_running),
      .o_ring_cons     (gate.ring_cons),
      .o_job_done_evt  (gate.job_done_evt),
      .o_desc_err_valid(gate.desc_err_valid),
      .o_desc_err      (gate.desc_err),
      .i_ctx_reset_req (i_ctx_reset_req),
      .i_ctx_halted    (i_ctx_halted),
      .i_sched_busy    (i_sched_busy),
      .i_tcache_busy   (i_tcache_busy),
      .i_rd_busy       (i_rd_busy),
      .i_wr_busy       (i_wr_busy),
      .o_ctx_drain     (gate.ctx_drain),
      .o_ctx_clear     (gate.ctx_clear),
      .o_reset_busy    (gate.reset_busy),
      .o_reset_done_evt(gate.reset_done_evt)
  );

  // start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // The error data is compared only while it is flagged valid, because the
  // fault unit reads o_desc_err under o_desc_err_valid alone.
  always_comb begin
    if (started_r) begin
      assert (gold.desc_err_valid == gate.desc_err_valid);
      assert (!gold.desc_err_valid || gold.desc_err == gate.desc_err);
      assert ({gold.rd_req_valid, gold.rd_req, gold.rd_rsp_ready, gold.job, gold.job_running,
               gold.ring_cons, gold.job_done_evt, gold.ctx_drain, gold.ctx_clear,
               gold.reset_busy, gold.reset_done_evt} ==
              {gate.rd_req_valid, gate.rd_req, gate.rd_rsp_ready, gate.job, gate.job_running,
               gate.ring_cons, gate.job_done_evt, gate.ctx_drain, gate.ctx_clear,
               gate.reset_busy, gate.reset_done_evt});
    end
  end

endmodule
