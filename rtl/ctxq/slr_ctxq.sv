// Descriptor rings and context reset

module slr_ctxq
  import slr_pkg::*;
  import slr_ctxq_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // The ring is polled by comparing indices, so the doorbell pulse and the
    // other policy fields are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t  [NUM_CTX-1:0]       i_ctx_cfg,
    input  ring_cfg_t [NUM_CTX-1:0]       i_ring,
    input  logic      [NUM_CTX-1:0]       i_doorbell,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [COORD_W-1:0]       i_width,
    output logic                          o_rd_req_valid,
    input  logic                          i_rd_req_ready,
    output rd_req_t                       o_rd_req,
    input  logic                          i_rd_rsp_valid,
    output logic                          o_rd_rsp_ready,
    // The tag is not needed because the response names its context.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t                       i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output job_t      [NUM_CTX-1:0]       o_job,
    input  logic      [NUM_CTX-1:0]       i_job_done,
    output logic      [NUM_CTX-1:0]       o_job_running,
    output logic      [NUM_CTX-1:0][15:0] o_ring_cons,
    output logic      [NUM_CTX-1:0]       o_job_done_evt,
    output logic                          o_desc_err_valid,
    output desc_err_t                     o_desc_err,
    input  logic      [NUM_CTX-1:0]       i_ctx_reset_req,
    input  logic      [NUM_CTX-1:0]       i_ctx_halted,
    input  logic      [NUM_CTX-1:0]       i_sched_busy,
    input  logic      [NUM_CTX-1:0]       i_tcache_busy,
    input  logic      [NUM_CTX-1:0]       i_rd_busy,
    input  logic      [NUM_CTX-1:0]       i_wr_busy,
    output logic      [NUM_CTX-1:0]       o_ctx_drain,
    output logic      [NUM_CTX-1:0]       o_ctx_clear,
    output logic      [NUM_CTX-1:0]       o_reset_busy,
    output logic      [NUM_CTX-1:0]       o_reset_done_evt
);

  // per-context job state
  ctx_state_e   [NUM_CTX-1:0]               state_r;
  ctx_state_e   [NUM_CTX-1:0]               state_nxt;
  logic         [NUM_CTX-1:0][        15:0] cons_r;
  logic         [NUM_CTX-1:0]               job_valid_r;
  job_t         [NUM_CTX-1:0]               job_r;
  desc_head_t   [NUM_CTX-1:0]               head_r;
  logic         [NUM_CTX-1:0]               tail_nz_r;
  logic         [NUM_CTX-1:0]               read_err_r;
  logic         [NUM_CTX-1:0]               second_beat_r;
  logic         [NUM_CTX-1:0]               blocked;
  logic         [NUM_CTX-1:0]               want;

  // fetch request
  logic                                     req_valid_r;
  rd_req_t                                  req_r;
  logic                                     req_load;
  logic         [  CTX_W-1:0]               req_ctx;
  logic         [  CTX_W-1:0]               req_last_r;
  logic         [ ADDR_W-1:0]               req_addr;

  // response and check
  logic                                     beat;
  logic         [  CTX_W-1:0]               beat_ctx;
  logic                                     chk_valid_r;
  logic         [  CTX_W-1:0]               chk_ctx_r;
  desc_err_e                                chk_err;
  logic                                     err_valid_r;
  desc_err_t                                err_r;
  logic         [NUM_CTX-1:0]               done_evt_r;

  // context reset
  reset_state_e [NUM_CTX-1:0]               rs_r;
  logic         [NUM_CTX-1:0][SETTLE_W-1:0] settle_r;
  logic         [NUM_CTX-1:0]               clear;
  logic         [NUM_CTX-1:0]               reset_done_r;
  logic         [NUM_CTX-1:0]               drained;

  // pick the next ring to fetch from
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      blocked[c] = i_ctx_halted[c] || (rs_r[c] != RS_IDLE);
      want[c] = i_ctx_cfg[c].open && !blocked[c] && (state_r[c] == CS_IDLE)
                && (i_ring[c].prod != cons_r[c]);
    end
  end

  always_comb begin
    req_ctx = req_last_r;
    for (int step = NUM_CTX; step >= 1; step--) begin
      if (want[(int'(req_last_r)+step)%NUM_CTX]) begin
        req_ctx = CTX_W'(unsigned'((int'(req_last_r) + step) % NUM_CTX));
      end
    end
  end

  assign req_load = (!req_valid_r || i_rd_req_ready) && (want != '0) && i_rst_n;

  // entry address: base plus the index modulo the ring size
  always_comb begin
    logic [15:0] index_mask;
    index_mask = 16'((17'd1 << i_ring[req_ctx].size_log2) - 17'd1);
    req_addr = i_ring[req_ctx].base
               + {{(ADDR_W - 16 - DESC_BYTES_LOG2) {1'b0}},
                  cons_r[req_ctx] & index_mask, {DESC_BYTES_LOG2{1'b0}}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_last_r  <= CTX_W'(unsigned'(NUM_CTX - 1));
    end else begin
      if (req_load) begin
        req_valid_r <= 1'b1;
        req_last_r  <= req_ctx;
      end else if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r.addr <= req_addr;
      req_r.len  <= 4'd1;
      req_r.ctx  <= req_ctx;
      req_r.rt   <= 1'b0;
      req_r.tag  <= 8'(req_ctx);
    end
  end

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req = req_r;
  assign o_rd_rsp_ready = i_rst_n;

  // collect the two beats of a descriptor
  assign beat = i_rd_rsp_valid && i_rst_n;
  assign beat_ctx = i_rd_rsp.ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_beat_r <= '0;
    end else if (beat) begin
      second_beat_r[beat_ctx] <= !i_rd_rsp.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      if (!second_beat_r[beat_ctx]) begin
        head_r[beat_ctx] <= desc_head_t'(i_rd_rsp.data[DESC_HEAD_WORDS*32-1:0]);
        tail_nz_r[beat_ctx] <= i_rd_rsp.data[AXI_DATA_W-1:DESC_HEAD_WORDS*32] != '0;
        read_err_r[beat_ctx] <= i_rd_rsp.resp[1];
      end else begin
        tail_nz_r[beat_ctx]  <= tail_nz_r[beat_ctx] || (i_rd_rsp.data != '0);
        read_err_r[beat_ctx] <= read_err_r[beat_ctx] || i_rd_rsp.resp[1];
      end
    end
  end

  // check the completed descriptor one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_ctx_r   <= '0;
    end else begin
      chk_valid_r <= beat && i_rd_rsp.last;
      chk_ctx_r   <= beat_ctx;
    end
  end

  assign chk_err = desc_check(head_r[chk_ctx_r], tail_nz_r[chk_ctx_r], i_width);

  // job state per context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      state_nxt[c] = state_r[c];
      case (state_r[c])
        CS_IDLE: begin
          if (req_load && req_ctx == CTX_W'(unsigned'(c))) begin
            state_nxt[c] = CS_FETCH;
          end
        end
        CS_FETCH: begin
          if (beat && i_rd_rsp.last && beat_ctx == CTX_W'(unsigned'(c))) begin
            state_nxt[c] = CS_CHECK;
          end
        end
        CS_CHECK: begin
          if (blocked[c]) begin
            state_nxt[c] = CS_IDLE;
          end else if (read_err_r[c] || chk_err != DESC_ERR_NONE) begin
            state_nxt[c] = CS_STOP;
          end else begin
            state_nxt[c] = CS_RUN;
          end
        end
        CS_RUN: begin
          if (i_job_done[c]) begin
            state_nxt[c] = CS_IDLE;
          end else if (blocked[c]) begin
            state_nxt[c] = CS_STOP;
          end
        end
        CS_STOP: begin
          state_nxt[c] = CS_STOP;
        end
        default: begin
          state_nxt[c] = CS_IDLE;
        end
      endcase
      if (clear[c]) begin
        state_nxt[c] = CS_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        state_r[c] <= CS_IDLE;
      end
      cons_r <= '0;
      done_evt_r <= '0;
      err_valid_r <= 1'b0;
      err_r <= '0;
      job_valid_r <= '0;
    end else begin
      state_r <= state_nxt;
      done_evt_r <= '0;
      err_valid_r <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        // The fields stay after the job ends because writes may be in flight.
        if (state_r[c] == CS_RUN && state_nxt[c] != CS_RUN) begin
          job_valid_r[c] <= 1'b0;
        end
        if (state_r[c] == CS_RUN && state_nxt[c] == CS_IDLE && !clear[c]) begin
          cons_r[c] <= cons_r[c] + 1'b1;
          done_evt_r[c] <= 1'b1;
        end
        if (state_r[c] == CS_CHECK && state_nxt[c] == CS_RUN) begin
          job_valid_r[c] <= 1'b1;
        end
        if (clear[c]) begin
          cons_r[c] <= '0;
          job_valid_r[c] <= 1'b0;
        end
      end
      if (chk_valid_r && !blocked[chk_ctx_r] && !read_err_r[chk_ctx_r]
          && chk_err != DESC_ERR_NONE) begin
        err_valid_r <= 1'b1;
        err_r.ctx   <= chk_ctx_r;
        err_r.code  <= chk_err;
      end
    end
  end

  // job fields from the checked descriptor
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state_r[c] == CS_CHECK && state_nxt[c] == CS_RUN) begin
        job_r[c].valid <= 1'b1;
        job_r[c].eye   <= head_r[c][0][8];
        job_r[c].scale <= head_r[c][0][11:10];
        job_r[c].fmt   <= fmt_e'(head_r[c][0][14:12]);
        job_r[c].dst   <= {head_r[c][2][7:0], head_r[c][1]};
        job_r[c].pitch <= head_r[c][3][23:0];
        job_r[c].tag   <= head_r[c][0][31:16];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_job[c] = job_r[c];
      o_job[c].valid = job_valid_r[c];
    end
  end

  assign o_ring_cons = cons_r;
  assign o_job_done_evt = done_evt_r;
  assign o_desc_err_valid = err_valid_r;
  assign o_desc_err = err_r;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_job_running[c] = job_valid_r[c];
    end
  end

  // Context reset. The drain and clear steps each wait a few cycles before
  // sampling the busy flags, because the other units see o_ctx_drain and
  // o_ctx_clear through registers and raise their busy flags a cycle late.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      drained[c] = !i_sched_busy[c] && !i_tcache_busy[c] && !i_rd_busy[c] && !i_wr_busy[c]
                   && (state_r[c] != CS_FETCH) && (state_r[c] != CS_CHECK)
                   && !(req_valid_r && req_r.ctx == CTX_W'(unsigned'(c)));
      clear[c] = (rs_r[c] == RS_CLEAR);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rs_r[c] <= RS_IDLE;
      end
      settle_r <= '0;
      reset_done_r <= '0;
    end else begin
      reset_done_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (settle_r[c] != '0) begin
          settle_r[c] <= settle_r[c] - 1'b1;
        end
        case (rs_r[c])
          RS_IDLE: begin
            if (i_ctx_reset_req[c]) begin
              rs_r[c] <= RS_DRAIN;
              settle_r[c] <= SETTLE_W'(unsigned'(SETTLE_CYCLES));
            end
          end
          RS_DRAIN: begin
            if (settle_r[c] == '0 && drained[c]) begin
              rs_r[c] <= RS_CLEAR;
            end
          end
          RS_CLEAR: begin
            rs_r[c] <= RS_INVAL;
            settle_r[c] <= SETTLE_W'(unsigned'(SETTLE_CYCLES));
          end
          RS_INVAL: begin
            if (settle_r[c] == '0 && !i_tcache_busy[c]) begin
              rs_r[c] <= RS_IDLE;
              reset_done_r[c] <= 1'b1;
            end
          end
          default: begin
            rs_r[c] <= RS_IDLE;
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_drain[c]  = (rs_r[c] != RS_IDLE);
      o_reset_busy[c] = (rs_r[c] != RS_IDLE);
    end
  end

  assign o_ctx_clear = clear;
  assign o_reset_done_evt = reset_done_r;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
  a_one_fetch_per_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_load |-> (state_r[req_ctx] == CS_IDLE));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> (state_r[beat_ctx] == CS_FETCH));
  logic [NUM_CTX-1:0] in_run;
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      in_run[c] = (state_r[c] == CS_RUN);
    end
  end
  a_job_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_running == in_run);
  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_clear != '0) |=> ((o_ctx_clear & $past(
      o_ctx_clear
  )) == '0));
  a_clear_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_ctx_clear & (i_sched_busy | i_rd_busy | i_wr_busy)) == '0));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_rd_req_valid && !o_rd_rsp_ready));
`endif

endmodule
