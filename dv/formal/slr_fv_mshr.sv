// MSHR proof harness

module slr_fv_mshr
  import slr_pkg::*;
  import slr_tcache_pkg::*;
#(
    parameter int MSHRS = 4,
    parameter int BANKS = 2,
    parameter int GROUPS = 2,
    parameter int CTXS = 2,
    localparam int ENTRY_W = $clog2(MSHRS),
    localparam int STALE_W = 5
) (
    input logic                      i_clk,
    input bind_set_t                 i_bind,
    input logic        [NUM_CTX-1:0] i_ctx_halted,
    input logic        [  BANKS-1:0] i_alloc,
    input mshr_alloc_t [  BANKS-1:0] i_alloc_info,
    input logic                      i_rd_req_ready,
    input logic                      i_rd_rsp_valid,
    input rd_rsp_t                   i_rd_rsp
);

  logic                             rst_n_r = 1'b0;
  logic     [OFFER_W-1:0]           offers;
  logic     [OFFER_W-1:0]           alloc_count;
  logic                             rd_req_valid;
  rd_req_t                          rd_req;
  logic                             rd_rsp_ready;
  logic                             fill_valid;
  fill_wr_t                         fill;
  logic                             done_valid;
  logic     [ BANK_W-1:0]           done_bank;
  logic     [ LINE_W-1:0]           done_line;
  logic     [NUM_CTX-1:0]           ctx_busy;
  logic     [NUM_CTX-1:0][MSHR_W:0] count;
  logic     [   MSHR_W:0]           be_count;

  // hold reset for the first cycle only
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  slr_tcache_mshr #(
      .MSHRS (MSHRS),
      .BANKS (BANKS),
      .GROUPS(GROUPS)
  ) u_mshr (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_bind        (i_bind),
      .i_ctx_halted  (i_ctx_halted),
      .o_offers      (offers),
      .i_alloc       (i_alloc),
      .i_alloc_info  (i_alloc_info),
      .o_count       (count),
      .o_be_count    (be_count),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (rd_req),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .o_rd_rsp_ready(rd_rsp_ready),
      .i_rd_rsp      (i_rd_rsp),
      .o_fill_valid  (fill_valid),
      .o_fill        (fill),
      .o_done_valid  (done_valid),
      .o_done_bank   (done_bank),
      .o_done_line   (done_line),
      .o_ctx_busy    (ctx_busy)
  );

  // Model the read master as it answers the cache: every read sent is
  // answered once with its tag and context. Reads of a halted context are
  // answered in any order with any of their tags, because the cache drops
  // them by context.
  logic [  MSHRS-1:0][        1:0]            live_r;
  logic [  MSHRS-1:0][        1:0][CTX_W-1:0] live_ctx_r;
  logic [NUM_CTX-1:0][STALE_W-1:0]            stale_r;
  logic [NUM_CTX-1:0][STALE_W-1:0]            stale_now;
  logic [NUM_CTX-1:0]                         halted_r;
  logic [NUM_CTX-1:0]                         unhalt_ok_r;
  logic                                       send;
  logic [ENTRY_W-1:0]                         send_mshr;
  logic [ENTRY_W-1:0]                         rsp_mshr;
  logic                                       rsp_live;

  assign send = rd_req_valid && i_rd_req_ready;
  assign send_mshr = rd_req.tag[ENTRY_W:1];
  assign rsp_mshr = i_rd_rsp.tag[ENTRY_W:1];
  assign rsp_live = live_r[rsp_mshr][i_rd_rsp.tag[0]]
                    && (live_ctx_r[rsp_mshr][i_rd_rsp.tag[0]] == i_rd_rsp.ctx);

  // count the reads each halted context is still owed
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      stale_now[c] = stale_r[c];
      if (i_ctx_halted[c]) begin
        for (int m = 0; m < MSHRS; m++) begin
          for (int r = 0; r < 2; r++) begin
            if (live_r[m][r] && (int'(live_ctx_r[m][r]) == c)) begin
              stale_now[c] = stale_now[c] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      live_r <= '0;
      stale_r <= '0;
      halted_r <= '0;
      unhalt_ok_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [STALE_W-1:0] stale;
        stale = stale_now[c];
        if (send && i_ctx_halted[c] && (int'(rd_req.ctx) == c)) begin
          stale = stale + 1'b1;
        end
        if (i_rd_rsp_valid && i_ctx_halted[c] && (int'(i_rd_rsp.ctx) == c)) begin
          stale = stale - 1'b1;
        end
        stale_r[c] <= stale;
      end
      for (int m = 0; m < MSHRS; m++) begin
        for (int r = 0; r < 2; r++) begin
          if (live_r[m][r] && i_ctx_halted[live_ctx_r[m][r]]) begin
            live_r[m][r] <= 1'b0;
          end
          if (i_rd_rsp_valid && !i_ctx_halted[i_rd_rsp.ctx] && (int'(rsp_mshr) == m)
              && (int'(i_rd_rsp.tag[0]) == r)) begin
            live_r[m][r] <= 1'b0;
          end
          if (send && !i_ctx_halted[rd_req.ctx] && (int'(send_mshr) == m)
              && (int'(rd_req.tag[0]) == r)) begin
            live_r[m][r] <= 1'b1;
            live_ctx_r[m][r] <= rd_req.ctx;
          end
        end
      end
      halted_r <= i_ctx_halted;
      for (int c = 0; c < NUM_CTX; c++) begin
        unhalt_ok_r[c] <= (stale_now[c] == '0) && !ctx_busy[c];
      end
    end
  end

  // answer only reads that are owed, with their own tag and context
  m_rsp_owed :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !i_rd_rsp_valid || (i_ctx_halted[i_rd_rsp.ctx] ? (stale_now[i_rd_rsp.ctx] != '0)
                                                      : rsp_live));
  m_rsp_single_beat :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) !i_rd_rsp_valid || i_rd_rsp.last);

  // allocate no more lines than the MSHRs offer
  always_comb begin
    alloc_count = '0;
    for (int b = 0; b < BANKS; b++) begin
      alloc_count = alloc_count + OFFER_W'(i_alloc[b]);
    end
  end

  m_alloc_offered :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) alloc_count <= offers);

  // allocate nothing for a halted context
  m_alloc_live :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !(i_alloc[0] && i_ctx_halted[i_alloc_info[0].ctx])
      && !(i_alloc[BANKS-1] && i_ctx_halted[i_alloc_info[BANKS-1].ctx]));

  // release a halt only once the context has drained
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_halt
    m_unhalt_drained :
    assume property (@(posedge i_clk) disable iff (!rst_n_r)
        !(halted_r[c] && !i_ctx_halted[c]) || unhalt_ok_r[c]);
  end

  // Use only the first CTXS contexts, because every context is handled
  // by the same logic and two are enough for one to disturb another.
  m_alloc_ctx :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      (int'(i_alloc_info[0].ctx) < CTXS) && (int'(i_alloc_info[BANKS-1].ctx) < CTXS));
  m_halt_ctx :
  assume property (@(posedge i_clk) disable iff (!rst_n_r) (i_ctx_halted >> CTXS) == '0);

  // keep the model's counters inside their width
  a_stale_room :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) stale_now[rd_req.ctx] != '1);

  // Relate the model, the property tracker and the request pipeline, so
  // that induction starts only from states the design can reach.
  logic [  MSHRS-1:0][1:0][2:0] in_pipe;
  logic [NUM_CTX-1:0][3:0]      pipe_ctx;
  logic                         pipe_stray;

  always_comb begin
    logic [2:0] fifo_index;
    in_pipe = '0;
    pipe_ctx = '0;
    pipe_stray = 1'b0;
    if (u_mshr.p1_valid_r) begin
      pipe_ctx[u_mshr.p1_info_r.ctx] = pipe_ctx[u_mshr.p1_info_r.ctx] + 1'b1;
      if (!i_ctx_halted[u_mshr.p1_info_r.ctx]) begin
        in_pipe[u_mshr.p1_mshr_r][u_mshr.p1_row_r] =
            in_pipe[u_mshr.p1_mshr_r][u_mshr.p1_row_r] + 1'b1;
        pipe_stray = pipe_stray || !u_mshr.busy_r[u_mshr.p1_mshr_r]
                     || (u_mshr.info_r[u_mshr.p1_mshr_r].ctx != u_mshr.p1_info_r.ctx);
      end
    end
    if (u_mshr.p2_valid_r) begin
      pipe_ctx[u_mshr.p2_req_r.ctx] = pipe_ctx[u_mshr.p2_req_r.ctx] + 1'b1;
      if (!i_ctx_halted[u_mshr.p2_req_r.ctx]) begin
        in_pipe[u_mshr.p2_req_r.tag[ENTRY_W:1]][u_mshr.p2_req_r.tag[0]] =
            in_pipe[u_mshr.p2_req_r.tag[ENTRY_W:1]][u_mshr.p2_req_r.tag[0]] + 1'b1;
        pipe_stray = pipe_stray || !u_mshr.busy_r[u_mshr.p2_req_r.tag[ENTRY_W:1]]
                     || (u_mshr.info_r[u_mshr.p2_req_r.tag[ENTRY_W:1]].ctx != u_mshr.p2_req_r.ctx);
      end
    end
    for (int k = 0; k < 4; k++) begin
      rd_req_t entry;
      fifo_index = 3'(u_mshr.u_req_fifo.rptr_r) + 3'(k);
      entry = u_mshr.u_req_fifo.mem_r[fifo_index[1:0]];
      if (k < int'(u_mshr.u_req_fifo.count_r)) begin
        pipe_ctx[entry.ctx] = pipe_ctx[entry.ctx] + 1'b1;
        if (!i_ctx_halted[entry.ctx]) begin
          in_pipe[entry.tag[ENTRY_W:1]][entry.tag[0]] =
              in_pipe[entry.tag[ENTRY_W:1]][entry.tag[0]] + 1'b1;
          pipe_stray = pipe_stray || !u_mshr.busy_r[entry.tag[ENTRY_W:1]]
                       || (u_mshr.info_r[entry.tag[ENTRY_W:1]].ctx != entry.ctx);
        end
      end
    end
  end

  a_fifo_ptrs :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      (u_mshr.u_req_fifo.count_r <= 3'd4)
      && (u_mshr.u_req_fifo.wptr_r == 2'(u_mshr.u_req_fifo.rptr_r + u_mshr.u_req_fifo.count_r)));
  a_pipe_room :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      (int'(u_mshr.u_req_fifo.count_r) + int'(u_mshr.p1_valid_r) + int'(u_mshr.p2_valid_r)) <= 4);
  a_pipe_owned :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !pipe_stray);

  logic [NUM_CTX-1:0][MSHR_W:0] busy_ctx;

  always_comb begin
    busy_ctx = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (u_mshr.busy_r[m]) begin
        busy_ctx[u_mshr.info_r[m].ctx] = busy_ctx[u_mshr.info_r[m].ctx] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_inv
    a_stale_bound :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        ({1'b0, stale_now[c]} + 6'(pipe_ctx[c])) <= 6'(2 * MSHRS));
    a_count_busy :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        halted_r[c] || (u_mshr.count_r[c] == busy_ctx[c]));
    a_inflight_count :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) u_mshr.inflight_r[c] == pipe_ctx[c]);
    a_stale_clear :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        halted_r[c] || (stale_r[c] == '0) || (c >= CTXS));
    a_count_clear :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        (c < CTXS) || ((u_mshr.count_r[c] == '0) && (u_mshr.inflight_r[c] == '0)));
  end

  for (genvar m = 0; m < MSHRS; m++) begin : g_entry_inv
    for (genvar r = 0; r < 2; r++) begin : g_row
      a_queued_matches :
      assert property (@(posedge i_clk) disable iff (!rst_n_r)
          !u_mshr.busy_r[m] || i_ctx_halted[u_mshr.info_r[m].ctx]
          || (3'(u_mshr.u_mshr_props.queued_r[m][r]) == in_pipe[m][r]));
      a_live_matches :
      assert property (@(posedge i_clk) disable iff (!rst_n_r)
          live_r[m][r] == u_mshr.u_mshr_props.sent_r[m][r]);
      a_live_owner :
      assert property (@(posedge i_clk) disable iff (!rst_n_r)
          !live_r[m][r] || (u_mshr.busy_r[m] && (live_ctx_r[m][r] == u_mshr.info_r[m].ctx)));
      a_recv_matches :
      assert property (@(posedge i_clk) disable iff (!rst_n_r)
          !u_mshr.busy_r[m] || (r == 1)
          || (u_mshr.recv_r[m] == 2'(u_mshr.u_mshr_props.filled_r[m][0])
                                 + 2'(u_mshr.u_mshr_props.filled_r[m][1])));
    end
  end

  // reach full use, shared offers, two-row fills and a late response
  c_all_busy :
  cover property (@(posedge i_clk) disable iff (!rst_n_r) offers == '0);
  c_two_groups :
  cover property (@(posedge i_clk) disable iff (!rst_n_r)
      (alloc_count == OFFER_W'(2)) && (u_mshr.taken == '1));
  c_done_row1 :
  cover property (@(posedge i_clk) disable iff (!rst_n_r) done_valid && fill.row);
  c_late_drop :
  cover property (@(posedge i_clk) disable iff (!rst_n_r)
      i_rd_rsp_valid && i_ctx_halted[i_rd_rsp.ctx] && u_mshr.busy_r[rsp_mshr]
      && (u_mshr.info_r[rsp_mshr].ctx != i_rd_rsp.ctx));

endmodule
