// Context reset proof harness

module slr_fv_ctxq
  import slr_pkg::*;
  import slr_ctxq_pkg::*;
(
    input logic                          i_clk,
    input ctx_cfg_t  [NUM_CTX-1:0]       i_ctx_cfg,
    input ring_cfg_t [NUM_CTX-1:0]       i_ring,
    input logic      [NUM_CTX-1:0]       i_doorbell,
    input logic      [COORD_W-1:0]       i_width,
    input logic                          i_rd_req_ready,
    input logic                          i_rd_rsp_valid,
    input rd_rsp_t                       i_rd_rsp,
    input logic      [NUM_CTX-1:0]       i_job_done,
    input logic      [NUM_CTX-1:0]       i_ctx_reset_req,
    input logic      [NUM_CTX-1:0]       i_ctx_halted,
    input logic      [NUM_CTX-1:0]       i_sched_busy,
    input logic      [NUM_CTX-1:0]       i_tcache_busy,
    input logic      [NUM_CTX-1:0]       i_rd_busy,
    input logic      [NUM_CTX-1:0]       i_wr_busy
);

  logic                          rst_n_r = 1'b0;
  logic                          rd_req_valid;
  rd_req_t                       rd_req;
  logic                          rd_rsp_ready;
  job_t      [NUM_CTX-1:0]       job;
  logic      [NUM_CTX-1:0]       job_running;
  logic      [NUM_CTX-1:0][15:0] ring_cons;
  logic      [NUM_CTX-1:0]       job_done_evt;
  logic                          desc_err_valid;
  desc_err_t                     desc_err;
  logic      [NUM_CTX-1:0]       ctx_drain;
  logic      [NUM_CTX-1:0]       ctx_clear;
  logic      [NUM_CTX-1:0]       reset_busy;
  logic      [NUM_CTX-1:0]       reset_done_evt;

  // hold reset for the first cycle only
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  slr_ctxq u_ctxq (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_ctx_cfg       (i_ctx_cfg),
      .i_ring          (i_ring),
      .i_doorbell      (i_doorbell),
      .i_width         (i_width),
      .o_rd_req_valid  (rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_job           (job),
      .i_job_done      (i_job_done),
      .o_job_running   (job_running),
      .o_ring_cons     (ring_cons),
      .o_job_done_evt  (job_done_evt),
      .o_desc_err_valid(desc_err_valid),
      .o_desc_err      (desc_err),
      .i_ctx_reset_req (i_ctx_reset_req),
      .i_ctx_halted    (i_ctx_halted),
      .i_sched_busy    (i_sched_busy),
      .i_tcache_busy   (i_tcache_busy),
      .i_rd_busy       (i_rd_busy),
      .i_wr_busy       (i_wr_busy),
      .o_ctx_drain     (ctx_drain),
      .o_ctx_clear     (ctx_clear),
      .o_reset_busy    (reset_busy),
      .o_reset_done_evt(reset_done_evt)
  );

  // Model the read master: a descriptor read returns two beats in its own
  // context, the second with last set.
  logic [NUM_CTX-1:0] owed_r;
  logic [NUM_CTX-1:0] second_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      owed_r   <= '0;
      second_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (rd_req_valid && i_rd_req_ready && (int'(rd_req.ctx) == c)) begin
          owed_r[c] <= 1'b1;
        end
        if (i_rd_rsp_valid && (int'(i_rd_rsp.ctx) == c)) begin
          second_r[c] <= !i_rd_rsp.last;
          if (i_rd_rsp.last) begin
            owed_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  m_rsp_owed :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !i_rd_rsp_valid || owed_r[i_rd_rsp.ctx]);
  m_rsp_last :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !i_rd_rsp_valid || (i_rd_rsp.last == second_r[i_rd_rsp.ctx]));

  // relate the job state to the reads, so that induction starts from states the design can reach
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic pending;
    assign pending = rd_req_valid && (int'(rd_req.ctx) == c);

    a_fetch_owed :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (u_ctxq.state_r[c] == CS_FETCH) == (pending || owed_r[c]));
    a_one_read :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) !(pending && owed_r[c]));
    a_second_owed :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (!second_r[c] || owed_r[c]) && (second_r[c] == u_ctxq.second_beat_r[c]));

    // bound the drain counter by the reset step and its settle count
    a_quiet_owed :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        u_ctxq.u_ctxq_props.owed_r[c] == owed_r[c]);
    a_quiet_drain :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (u_ctxq.rs_r[c] != RS_DRAIN)
        || (int'(u_ctxq.u_ctxq_props.quiet_r[c]) + int'(u_ctxq.settle_r[c]) <= SETTLE_CYCLES + 1));
    a_quiet_clear :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (u_ctxq.rs_r[c] != RS_CLEAR)
        || (int'(u_ctxq.u_ctxq_props.quiet_r[c]) <= SETTLE_CYCLES + 2));
    a_quiet_inval :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (u_ctxq.rs_r[c] != RS_INVAL)
        || (int'(u_ctxq.u_ctxq_props.quiet_r[c]) + int'(u_ctxq.settle_r[c]) <= 2 * SETTLE_CYCLES + 3));
    a_settle_range :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        int'(u_ctxq.settle_r[c]) <= SETTLE_CYCLES);
  end

endmodule
