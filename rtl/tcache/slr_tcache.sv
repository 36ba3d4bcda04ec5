// Texel cache

module slr_tcache
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  glb_cfg_t                i_glb,
    input  bind_set_t               i_bind,
    input  ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input  logic                    i_in_valid,
    output logic                    o_in_ready,
    input  pdiv_out_t               i_in,
    output logic                    o_out_valid,
    input  logic                    i_out_ready,
    output tex_out_t                o_out,
    output logic                    o_rd_req_valid,
    input  logic                    i_rd_req_ready,
    output rd_req_t                 o_rd_req,
    input  logic                    i_rd_rsp_valid,
    output logic                    o_rd_rsp_ready,
    input  rd_rsp_t                 i_rd_rsp,
    input  logic      [NUM_CTX-1:0] i_ctx_rd_ok,
    input  logic      [NUM_CTX-1:0] i_ctx_halted,
    input  logic      [NUM_CTX-1:0] i_ctx_clear,
    output logic      [NUM_CTX-1:0] o_ctx_busy,
    input  logic      [NUM_EYES-1:0] i_lead_low,
    input  logic      [NUM_CTX-1:0] i_ctx_limited,
    input  logic      [NUM_CTX-1:0] i_ctx_held,
    input  logic      [NUM_CTX-1:0] i_ctx_bucket_held,
    input  logic                    i_sweep_valid,
    input  logic      [        7:0] i_sweep_key,
    output logic                    o_sweep_ready,
    output logic                    o_sweep_done,
    output logic                    o_be_pass_valid,
    output logic      [  CTX_W-1:0] o_be_pass_ctx
);

  // input skid to footprint
  logic                                                     skid_valid;
  logic                                                     skid_ready;
  pdiv_out_t                                                skid_data;

  // footprint to pass
  logic                                                     foot_valid;
  logic                                                     foot_ready;
  slot_t                                                    foot_slot;
  tap_info_t   [NUM_SAMPLES-1:0]                            foot_info;
  tap_t        [ NUM_TEXELS-1:0]                            foot_tap;
  slot_ctx_t                                                foot_ctx;
  next_tap_t   [NUM_SAMPLES-1:0]                            foot_next;
  logic        [    NUM_CTX-1:0]                            ctx_stop;
  logic        [    NUM_CTX-1:0]                            ctx_clearing;

  // pass to tags
  logic                                                     pass_valid;
  logic                                                     pass_ready;
  qentry_t                                                  pass;
  bank_req_t   [   TC_BANKS-1:0]                            pass_req;
  lookup_t                                                  lookup;
  logic                                                     lookup_valid;
  logic                                                     lookup_ready;

  // retry buffers to tags
  logic                                                     park;
  lookup_t                                                  park_entry;
  logic                                                     retry_pop;
  logic        [    NUM_CTX-1:0]                            retry_room;
  logic        [    NUM_CTX-1:0]                            retry_held;
  logic        [    NUM_CTX-1:0]                            retry_valid;
  lookup_t     [    NUM_CTX-1:0]                            retry_head;
  logic        [    NUM_CTX-1:0]                            retry_busy;
  logic        [    NUM_CTX-1:0]                            room_ok;
  logic        [    NUM_CTX-1:0]                            retry_want;
  logic                                                     retry_sel;
  logic        [      CTX_W-1:0]                            retry_ctx;
  logic        [      CTX_W-1:0]                            retry_ptr_r;
  logic        [      GAP_W-1:0]                            retry_gap_r;
  logic                                                     tags_valid;
  logic                                                     retry_full;
  logic                                                     tags_ready;
  lookup_t                                                  tags_in;
  logic        [   TC_BANKS-1:0]                            tags_in_done;

  // display pass stepped aside from the compare stage
  logic                                                     way_wait;
  logic                                                     yield;
  logic        [   TC_BANKS-1:0]                            yield_done;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            yield_lines;
  logic                                                     yield_valid_r;
  lookup_t                                                  yield_r;
  logic        [   TC_BANKS-1:0]                            yield_done_r;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            yield_lines_r;

  // tags to queues and MSHRs
  logic        [ NUM_QUEUES-1:0]                            queue_room;
  logic                                                     push;
  logic        [    QUEUE_W-1:0]                            push_queue;
  qentry_t                                                  push_entry;
  logic        [    OFFER_W-1:0]                            mshr_offers;
  logic        [    NUM_CTX-1:0][      MSHR_W:0]            mshr_count;
  logic        [       MSHR_W:0]                            mshr_be_count;
  logic        [   TC_BANKS-1:0]                            alloc;
  mshr_alloc_t [   TC_BANKS-1:0]                            alloc_info;
  logic                                                     done_valid;
  logic        [     BANK_W-1:0]                            done_bank;
  logic        [     LINE_W-1:0]                            done_line;
  logic                                                     fill_valid;
  fill_wr_t                                                 fill;
  logic        [    NUM_CTX-1:0]                            mshr_busy;
  line_state_e [   TC_BANKS-1:0][BANK_LINES-1:0]            line_state;

  // queues to output
  logic        [ NUM_QUEUES-1:0]                            head_valid;
  qentry_t     [ NUM_QUEUES-1:0]                            head;
  qentry_t     [ NUM_QUEUES-1:0]                            head_next;
  logic        [ NUM_QUEUES-1:0]                            pop;
  logic        [   TC_BANKS-1:0]                            unpin;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            unpin_line;
  logic        [   TC_BANKS-1:0]                            bank_re;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            bank_raddr;
  logic        [   TC_BANKS-1:0][           1:0][ROW_W-1:0] bank_rdata;

  // best-effort group readiness
  logic        [    NUM_CTX-1:0]                            be_ready;
  logic        [    NUM_CTX-1:0]                            way_blocked;
  logic        [    NUM_CTX-1:0]                            aside_want;
  logic        [    NUM_CTX-1:0]                            aside;
  logic        [    NUM_CTX-1:0][    EPOCH_W-1:0]           be_epoch;
  logic        [ MARK_CNT_W-1:0]                            mark_count;
  logic        [      CTX_W-1:0]                            mark_ctx;
  logic                                                     unmark;
  logic        [      CTX_W-1:0]                            unmark_ctx;
  logic        [    EPOCH_W-1:0]                            unmark_epoch;
  logic                                                     pop_be_end;
  logic        [      CTX_W-1:0]                            pop_be_ctx;

  // halt after a read error, until the context reset clears the context
  logic        [    NUM_CTX-1:0]                            err_halt_r;
  logic        [    NUM_CTX-1:0]                            err_now;
  logic        [    NUM_CTX-1:0]                            halted;

  // surface-key sweep
  localparam int RETRY_CNT_W = $clog2(RETRY_DEPTH + 1);

  logic                                                     sweep_active_r;
  logic        [            7:0]                            sweep_key_r;
  logic                                                     sweep_lines;
  logic                                                     tags_key_busy;
  logic                                                     pipe_key_busy;
  logic                                                     pipe_key_busy_r;
  logic        [    NUM_CTX-1:0][RETRY_CNT_W-1:0]           retry_count_r;
  logic        [    NUM_CTX-1:0][RETRY_CNT_W-1:0]           sweep_older_r;
  logic        [RETRY_CNT_W+CTX_W-1:0]                      sweep_parked_r;
  logic                                                     park_key;
  logic                                                     pop_newer;
  logic                                                     sweep_clear;

  // contexts held by the read master or at their own MSHR cap
  logic        [    NUM_CTX-1:0]                            limited_r;
  logic        [    NUM_CTX-1:0]                            limited_now;
  logic        [    NUM_CTX-1:0]                            at_cap;
  logic        [    NUM_CTX-1:0][LIMIT_HOLD_W-1:0]          limit_hold_r;
  logic        [    NUM_CTX-1:0]                            reserve_limited;
  logic        [    NUM_CTX-1:0]                            held_r;
  logic        [    NUM_CTX-1:0][LIMIT_HOLD_W-1:0]          bucket_hold_r;
  logic        [    NUM_CTX-1:0]                            bucket_recent;

  // register copies of the configuration
  logic        [    NUM_CTX-1:0][            7:0]           mshr_cap_r;

  // slots inside the unit per context
  logic        [    NUM_CTX-1:0][SLOT_CNT_W-1:0]            slots_r;
  logic                                                     in_counted;
  logic                                                     out_counted;

  // Copy the MSHR caps into flops. The caps act on a write one cycle
  // late, as the tag stage does with its own copies.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      mshr_cap_r[c] <= i_ctx_cfg[c].mshr_cap;
    end
  end

  // Register the input so that lookup stalls never reach the input ready.
  slr_skid #(
      .WIDTH($bits(pdiv_out_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_in_valid),
      .o_ready(o_in_ready),
      .i_data (i_in),
      .o_valid(skid_valid),
      .i_ready(skid_ready),
      .o_data (skid_data)
  );

  slr_tcache_foot u_foot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_glb     (i_glb),
      .i_bind    (i_bind),
      .i_ctx_stop(ctx_stop),
      .i_valid   (skid_valid),
      .o_ready   (skid_ready),
      .i_in      (skid_data),
      .o_valid   (foot_valid),
      .i_ready   (foot_ready),
      .o_slot    (foot_slot),
      .o_info    (foot_info),
      .o_tap     (foot_tap),
      .o_ctx     (foot_ctx),
      .o_next    (foot_next)
  );

  slr_tcache_pass u_pass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(foot_valid),
      .o_ready(foot_ready),
      .i_slot (foot_slot),
      .i_info (foot_info),
      .i_tap  (foot_tap),
      .i_ctx  (foot_ctx),
      .i_next (foot_next),
      .o_valid(pass_valid),
      .i_ready(pass_ready),
      .o_pass (pass),
      .o_req  (pass_req)
  );

  // The skid holds the next pass and its tag address in flops, so the tag
  // stage's finish decision does not reach the line selection and footprint.
  slr_skid #(
      .WIDTH($bits(lookup_t))
  ) u_pass_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_valid),
      .o_ready(pass_ready),
      .i_data ({pass, pass_req}),
      .o_valid(lookup_valid),
      .i_ready(lookup_ready),
      .o_data (lookup)
  );

  // pick a retry buffer whose context has room, round robin
  always_comb begin
    logic [CTX_W-1:0] next;

    retry_want = retry_valid & room_ok & ~retry_busy;
    retry_ctx  = retry_ptr_r;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      next = retry_ptr_r + CTX_W'(k);
      if (retry_want[next]) begin
        retry_ctx = next;
      end
    end
  end

  // Retries take the compare stage when no new pass waits, or once in
  // RETRY_GAP cycles, so a context that keeps failing its retries costs the
  // display passes at most that share. A display pass without a replaceable
  // way lets every retry in, one between each of its own compare cycles.
  assign retry_sel = (retry_want != '0) && (!lookup_valid || (retry_gap_r == '0) || way_wait)
      && !(yield_valid_r && (retry_busy != '0));
  assign tags_valid = retry_sel || yield_valid_r || (lookup_valid && !retry_full);
  assign tags_in = retry_sel ? retry_head[retry_ctx] : (yield_valid_r ? yield_r : lookup);
  assign tags_in_done = (!retry_sel && yield_valid_r) ? yield_done_r : '0;
  assign lookup_ready = tags_ready && !retry_sel && !yield_valid_r && !retry_full;

  // hold the display pass that stepped aside until the retry has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_valid_r <= 1'b0;
    end else if (yield) begin
      yield_valid_r <= 1'b1;
    end else if (tags_ready && !retry_sel) begin
      yield_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (yield) begin
      yield_r       <= park_entry;
      yield_done_r  <= yield_done;
      yield_lines_r <= yield_lines;
    end
  end

  // A best-effort pass enters the compare stage only with room for it and
  // the pass ahead in its retry buffer, so it can always leave in its first
  // cycle. Otherwise it would hold the stage that the buffer drains through.
  always_comb begin
    retry_full = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (lookup.pass.slot.be && (lookup.pass.slot.ctx == c[CTX_W-1:0])
          && (int'(retry_count_r[c]) >= RETRY_DEPTH - 1)) begin
        retry_full = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_ptr_r <= '0;
      retry_gap_r <= '0;
    end else if (retry_sel && tags_ready) begin
      retry_ptr_r <= retry_ctx + 1'b1;
      retry_gap_r <= GAP_W'(RETRY_GAP - 1);
    end else if (retry_gap_r != '0) begin
      retry_gap_r <= retry_gap_r - 1'b1;
    end
  end

  // Report each new best-effort pass of the compare stage. Retries are not
  // reported, because they take the stage only in cycles that no new pass
  // wants or once in RETRY_GAP cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_be_pass_valid <= 1'b0;
      o_be_pass_ctx   <= '0;
    end else begin
      o_be_pass_valid <= tags_valid && tags_ready && !retry_sel && tags_in.pass.slot.be;
      o_be_pass_ctx   <= tags_in.pass.slot.ctx;
    end
  end

  // hold parked best-effort passes per context
  // Only the output queues use the entry behind the head.
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_t [NUM_CTX-1:0] retry_next;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_retry
    slr_tcache_queue #(
        .DEPTH(RETRY_DEPTH),
        .WIDTH($bits(lookup_t))
    ) u_retry (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (park && (park_entry.pass.slot.ctx == c[CTX_W-1:0])),
        .i_data (park_entry),
        .o_room (retry_room[c]),
        .o_held (retry_held[c]),
        .o_valid(retry_valid[c]),
        .i_pop  (retry_pop && retry_busy[c]),
        .o_data (retry_head[c]),
        .o_next (retry_next[c])
    );
  end

  slr_tcache_tags u_tags (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb          (i_glb),
      .i_ctx_cfg      (i_ctx_cfg),
      .i_ctx_rd_ok    (i_ctx_rd_ok),
      .i_ctx_halted   (halted),
      .i_ctx_clear    (i_ctx_clear),
      .i_lead_low     (i_lead_low),
      .i_ctx_held     (held_r),
      .i_reserve_limited(reserve_limited),
      .i_bucket_recent(bucket_recent),
      .o_ctx_stop     (ctx_stop),
      .o_ctx_clearing (ctx_clearing),
      .i_valid        (tags_valid),
      .o_ready        (tags_ready),
      .i_pass         (tags_in.pass),
      .i_req          (tags_in.req),
      .i_retry        (retry_sel),
      .i_done         (tags_in_done),
      .i_lines        (yield_lines_r),
      .o_way_wait     (way_wait),
      .o_yield        (yield),
      .o_yield_done   (yield_done),
      .o_yield_lines  (yield_lines),
      .i_retry_room   (retry_room),
      .i_retry_held   (retry_held),
      .o_park         (park),
      .o_park_entry   (park_entry),
      .o_retry_pop    (retry_pop),
      .o_retry_busy   (retry_busy),
      .o_room_ok      (room_ok),
      .o_way_blocked  (way_blocked),
      .i_aside        (aside),
      .o_aside_want   (aside_want),
      .i_queue_room   (queue_room),
      .o_push         (push),
      .o_push_queue   (push_queue),
      .o_push_entry   (push_entry),
      .i_mshr_offers  (mshr_offers),
      .i_mshr_count   (mshr_count),
      .i_mshr_be_count(mshr_be_count),
      .o_alloc        (alloc),
      .o_alloc_info   (alloc_info),
      .i_done_valid   (done_valid),
      .i_done_bank    (done_bank),
      .i_done_line    (done_line),
      .i_unpin        (unpin),
      .i_unpin_line   (unpin_line),
      .o_line_state   (line_state),
      .i_be_epoch     (be_epoch),
      .o_mark_count   (mark_count),
      .o_mark_ctx     (mark_ctx),
      .o_unmark       (unmark),
      .o_unmark_ctx   (unmark_ctx),
      .o_unmark_epoch (unmark_epoch),
      .i_sweep_active (sweep_active_r),
      .i_sweep_key    (sweep_key_r),
      .o_sweep_lines  (sweep_lines),
      .o_key_busy     (tags_key_busy)
  );

  slr_tcache_mshr u_mshr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bind        (i_bind),
      .i_ctx_halted  (halted),
      .o_offers      (mshr_offers),
      .i_alloc       (alloc),
      .i_alloc_info  (alloc_info),
      .o_count       (mshr_count),
      .o_be_count    (mshr_be_count),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .i_rd_rsp      (i_rd_rsp),
      .o_fill_valid  (fill_valid),
      .o_fill        (fill),
      .o_done_valid  (done_valid),
      .o_done_bank   (done_bank),
      .o_done_line   (done_line),
      .o_ctx_busy    (mshr_busy)
  );

  // queue passes per eye and per best-effort context
  // Only the retry buffers use their fill level.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] queue_held;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    slr_tcache_queue #(
        .DEPTH((q >= NUM_EYES) ? BE_QUEUE_DEPTH : RT_QUEUE_DEPTH),
        .WIDTH(QENTRY_W)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push && (push_queue == q[QUEUE_W-1:0])),
        .i_data (push_entry),
        .o_room (queue_room[q]),
        .o_held (queue_held[q]),
        .o_valid(head_valid[q]),
        .i_pop  (pop[q]),
        .o_data (head[q]),
        .o_next (head_next[q])
    );
  end

  slr_tcache_data u_data (
      .i_clk       (i_clk),
      .i_fill_valid(fill_valid),
      .i_fill      (fill),
      .i_re        (bank_re),
      .i_raddr     (bank_raddr),
      .o_rdata     (bank_rdata)
  );

  slr_tcache_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_halted   (halted),
      .i_lead_low     (i_lead_low),
      .i_ctx_held      (held_r),
      .i_be_ready      (be_ready),
      .i_way_blocked   (way_blocked),
      .i_aside_want    (aside_want),
      .o_aside         (aside),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .i_head_next     (head_next),
      .o_pop           (pop),
      .o_pop_be_end    (pop_be_end),
      .o_pop_be_ctx    (pop_be_ctx),
      .i_line_state   (line_state),
      .i_done_valid   (done_valid),
      .i_done_bank    (done_bank),
      .i_done_line    (done_line),
      .o_unpin        (unpin),
      .o_unpin_line   (unpin_line),
      .o_re           (bank_re),
      .o_raddr        (bank_raddr),
      .i_rdata        (bank_rdata),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (i_out_ready),
      .o_out          (o_out)
  );

  slr_tcache_group u_group (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_halted  (halted),
      .i_push_end    (push && (push_queue >= QUEUE_BE) && push_entry.last && push_entry.slot.last),
      .i_push_ctx    (CTX_W'(push_queue - QUEUE_BE)),
      .i_pop_end     (pop_be_end),
      .i_pop_ctx     (pop_be_ctx),
      .i_mark_count  (mark_count),
      .i_mark_ctx    (mark_ctx),
      .i_unmark      (unmark),
      .i_unmark_ctx  (unmark_ctx),
      .i_unmark_epoch(unmark_epoch),
      .o_epoch       (be_epoch),
      .o_ready       (be_ready)
  );

  // A pass left of the compare stage carries the key when any of its lines
  // does. The second skid entry cannot be seen, so a full skid counts too.
  always_comb begin
    pipe_key_busy = tags_key_busy || !pass_ready;
    park_key = 1'b0;
    for (int b = 0; b < TC_BANKS; b++) begin
      if (pass_valid && pass_req[b].used && (pass_req[b].tag.surface == sweep_key_r)) begin
        pipe_key_busy = 1'b1;
      end
      if (lookup_valid && lookup.req[b].used && (lookup.req[b].tag.surface == sweep_key_r)) begin
        pipe_key_busy = 1'b1;
      end
      if (yield_valid_r && yield_r.req[b].used && (yield_r.req[b].tag.surface == sweep_key_r)) begin
        pipe_key_busy = 1'b1;
      end
      if (park_entry.req[b].used && (park_entry.req[b].tag.surface == sweep_key_r)) begin
        park_key = 1'b1;
      end
    end
  end

  // a retry leaving its buffer was parked after the request
  always_comb begin
    pop_newer = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (retry_busy[c] && (sweep_older_r[c] == '0)) begin
        pop_newer = 1'b1;
      end
    end
  end

  // count the passes of each retry buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        retry_count_r[c] <= retry_count_r[c]
            + RETRY_CNT_W'(park && (park_entry.pass.slot.ctx == c[CTX_W-1:0]))
            - RETRY_CNT_W'(retry_pop && retry_busy[c]);
      end
    end
  end

  // Passes in a retry buffer at the request must leave it, and so must
  // those parked later with the key. Order within a buffer tells them apart.
  assign sweep_clear = !sweep_lines && !pipe_key_busy && !pipe_key_busy_r
      && (sweep_older_r == '0) && (sweep_parked_r == '0);
  assign o_sweep_ready = !sweep_active_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r  <= 1'b0;
      sweep_key_r     <= '0;
      sweep_older_r   <= '0;
      sweep_parked_r  <= '0;
      pipe_key_busy_r <= 1'b0;
      o_sweep_done    <= 1'b0;
    end else begin
      o_sweep_done    <= 1'b0;
      pipe_key_busy_r <= pipe_key_busy && sweep_active_r;
      if (i_sweep_valid && o_sweep_ready) begin
        sweep_active_r <= 1'b1;
        sweep_key_r    <= i_sweep_key;
        sweep_parked_r <= '0;
        pipe_key_busy_r <= 1'b1;
        for (int c = 0; c < NUM_CTX; c++) begin
          sweep_older_r[c] <= retry_count_r[c]
              + RETRY_CNT_W'(park && (park_entry.pass.slot.ctx == c[CTX_W-1:0]))
              - RETRY_CNT_W'(retry_pop && retry_busy[c]);
        end
      end else if (sweep_active_r) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (retry_pop && retry_busy[c] && (sweep_older_r[c] != '0)) begin
            sweep_older_r[c] <= sweep_older_r[c] - 1'b1;
          end
        end
        sweep_parked_r <= sweep_parked_r + (RETRY_CNT_W + CTX_W)'(park && park_key)
            - (RETRY_CNT_W + CTX_W)'(retry_pop && tags_key_busy && pop_newer);
        if (sweep_clear) begin
          sweep_active_r <= 1'b0;
          o_sweep_done   <= 1'b1;
        end
      end
    end
  end

  // An error response halts its context in the same cycle, ahead of the
  // fault unit, so the failed line never looks pending to a new lookup.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      err_now[c] = i_rd_rsp_valid && o_rd_rsp_ready && i_rd_rsp.resp[1]
          && (i_rd_rsp.ctx == c[CTX_W-1:0]);
    end
  end

  assign halted = i_ctx_halted | err_halt_r | err_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_halt_r <= '0;
    end else begin
      err_halt_r <= (err_halt_r | err_now) & ~i_ctx_clear;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      at_cap[c] = mshr_count[c] >= mshr_cap_r[c];
      limited_now[c] = i_ctx_limited[c] || at_cap[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limited_r <= '0;
    end else begin
      limited_r <= limited_now;
    end
  end

  // Only a context held by its own programmed limits is released below the
  // lead floor. A cap of every MSHR is no limit of its own, because the
  // context then waits on MSHRs that the others share.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        held_r[c] <= i_ctx_held[c] || (at_cap[c] && (int'(mshr_cap_r[c]) < TC_MSHRS));
      end
    end
  end

  // The read master drops a throttled context's flag for a few cycles
  // whenever its bucket lets one read go, and a pass waiting at the MSHR
  // reserve would take all its misses then. So the reserve keeps a context
  // limited until the flag has stayed low for LIMIT_HOLD cycles. A context's
  // own cap is left out, because it frees one MSHR at a time.
  //
  // A context held by its own bucket takes no miss while its reads wait,
  // because the MSHR would only wait behind them and the other display
  // contexts need it. Its flag is held in the same way. A context held by
  // its OUT_CAP alone is left out, because its waiting reads go out as its
  // own reads return and it already keeps off the MSHR reserve.
  function automatic logic [LIMIT_HOLD_W-1:0] hold_next(input logic flag,
                                                        input logic [LIMIT_HOLD_W-1:0] count);
    if (flag) begin
      return LIMIT_HOLD_W'(LIMIT_HOLD);
    end
    return (count != '0) ? count - 1'b1 : count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_hold_r <= '0;
      bucket_hold_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        limit_hold_r[c] <= hold_next(i_ctx_limited[c], limit_hold_r[c]);
        bucket_hold_r[c] <= hold_next(i_ctx_bucket_held[c], bucket_hold_r[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      reserve_limited[c] = limited_r[c] || (limit_hold_r[c] != '0);
      bucket_recent[c] = bucket_hold_r[c] != '0;
    end
  end

  // count slots inside per context
  // Leave out fill and background slots, which read nothing. A context being
  // reset keeps issuing fill slots for its layers, and background slots carry
  // context 0, so counting either would hold the drain until the frame ends.
  assign in_counted = slot_counts_busy(i_in.slot);
  assign out_counted = slot_counts_busy(o_out.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        slots_r[c] <= slots_r[c]
            + SLOT_CNT_W'(i_in_valid && o_in_ready && in_counted
                          && (i_in.slot.ctx == c[CTX_W-1:0]))
            - SLOT_CNT_W'(o_out_valid && i_out_ready && out_counted
                          && (o_out.slot.ctx == c[CTX_W-1:0]));
      end
    end
  end

  // hold a context busy while it has slots, MSHRs, unsent reads or an invalidation
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (slots_r[c] != '0) || mshr_busy[c] || ctx_clearing[c];
    end
  end

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_in_valid && !o_in_ready) |=> i_in_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_rd_req_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> ((o_rd_req.len == '0) && (o_rd_req.addr[4:0] == '0)));
`endif

endmodule
