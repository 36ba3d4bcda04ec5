// Texel cache tag stage and allocation

module slr_tcache_tags
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Only some fields of the shared configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t               i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input  logic     [NUM_CTX-1:0] i_ctx_rd_ok,
    input  logic     [NUM_CTX-1:0] i_ctx_halted,
    input  logic     [NUM_CTX-1:0] i_ctx_clear,
    input  logic     [NUM_EYES-1:0] i_lead_low,
    input  logic     [NUM_CTX-1:0] i_ctx_held,
    input  logic     [NUM_CTX-1:0] i_reserve_limited,
    input  logic     [NUM_CTX-1:0] i_bucket_recent,
    output logic     [NUM_CTX-1:0] o_ctx_stop,
    output logic     [NUM_CTX-1:0] o_ctx_clearing,

    // pass from line selection or from a retry buffer
    input  logic                     i_valid,
    output logic                     o_ready,
    input  qentry_t                  i_pass,
    input  bank_req_t [TC_BANKS-1:0] i_req,
    input  logic                     i_retry,
    input  logic      [TC_BANKS-1:0]             i_done,
    input  logic      [TC_BANKS-1:0][LINE_W-1:0] i_lines,

    // display pass without a replaceable way, stepping aside for retries
    output logic                                o_way_wait,
    output logic                                o_yield,
    output logic      [TC_BANKS-1:0]             o_yield_done,
    output logic      [TC_BANKS-1:0][LINE_W-1:0] o_yield_lines,

    // best-effort retry buffers
    input  logic    [NUM_CTX-1:0] i_retry_room,
    input  logic    [NUM_CTX-1:0] i_retry_held,
    output logic                  o_park,
    output lookup_t               o_park_entry,
    output logic                  o_retry_pop,
    output logic    [NUM_CTX-1:0] o_retry_busy,
    output logic    [NUM_CTX-1:0] o_room_ok,
    output logic    [NUM_CTX-1:0] o_way_blocked,

    // partly queued groups set aside in a staging region
    input  logic    [NUM_CTX-1:0] i_aside,
    output logic    [NUM_CTX-1:0] o_aside_want,

    // looked-up pass toward the reorder queues
    input  logic    [NUM_QUEUES-1:0] i_queue_room,
    output logic                     o_push,
    output logic    [   QUEUE_W-1:0] o_push_queue,
    output qentry_t                  o_push_entry,

    // MSHR allocation
    input  logic        [ OFFER_W-1:0]           i_mshr_offers,
    input  logic        [ NUM_CTX-1:0][MSHR_W:0] i_mshr_count,
    input  logic        [    MSHR_W:0]           i_mshr_be_count,
    output logic        [TC_BANKS-1:0]           o_alloc,
    output mshr_alloc_t [TC_BANKS-1:0]           o_alloc_info,

    // line completion from the MSHRs
    input logic              i_done_valid,
    input logic [BANK_W-1:0] i_done_bank,
    input logic [LINE_W-1:0] i_done_line,

    // pins released by the data read
    input logic [TC_BANKS-1:0]             i_unpin,
    input logic [TC_BANKS-1:0][LINE_W-1:0] i_unpin_line,

    output line_state_e [TC_BANKS-1:0][BANK_LINES-1:0] o_line_state,

    // best-effort lines pinned while pending, by group epoch
    input  logic [NUM_CTX-1:0][EPOCH_W-1:0] i_be_epoch,
    output logic [ MARK_CNT_W-1:0]          o_mark_count,
    output logic [      CTX_W-1:0]          o_mark_ctx,
    output logic                            o_unmark,
    output logic [      CTX_W-1:0]          o_unmark_ctx,
    output logic [    EPOCH_W-1:0]          o_unmark_epoch,

    // surface-key sweep
    input  logic       i_sweep_active,
    input  logic [7:0] i_sweep_key,
    output logic       o_sweep_lines,
    output logic       o_key_busy
);

  localparam int PAIR_W = COORD_W - 1;
  localparam int ROOM_W = MSHR_W + 3;
  localparam int ASIDE_WAIT = 64;
  localparam int LIMIT_W = $clog2(ASIDE_WAIT + 1);

  // pass in the tag stage
  logic                                            valid_r;
  logic                                            retry_r;
  qentry_t                                         pass_r;
  bank_req_t   [TC_BANKS-1:0]                      req_r;
  logic        [TC_BANKS-1:0]                      done_r;

  logic        [NUM_EYES-1:0][PAIR_W-1:0]          eye_pair_r;
  logic        [  PAIR_W-1:0]                      pass_pair;
  logic        [NUM_EYES-1:0]                      pair_moved;
  logic                                            sweep_lines_r;
  logic        [ NUM_CTX-1:0]                      clearing_r;

  // configuration as the stage sees it, one cycle after the registers
  logic        [ TC_WAYS-1:0]                      pass_way_mask_r;
  logic        [ NUM_CTX-1:0][        7:0]         mshr_cap_r;
  logic        [        7:0]                       be_mshr_max_r;
  logic        [ NUM_CTX-1:0][ NUM_CTX-1:0]        share_way_r;

  // per-bank results
  logic        [TC_BANKS-1:0]                      hit;
  logic        [TC_BANKS-1:0]                      victim_found;
  logic        [TC_BANKS-1:0][LINE_W-1:0]          commit_line;
  logic        [TC_BANKS-1:0][LINE_W-1:0]          bank_line;
  logic        [TC_BANKS-1:0]                      hit_mark;
  logic        [TC_BANKS-1:0]                      done_mark;
  logic        [TC_BANKS-1:0][ CTX_W-1:0]          done_owner;
  logic        [TC_BANKS-1:0][EPOCH_W-1:0]         done_epoch;
  logic        [TC_BANKS-1:0][NUM_CTX-1:0]         bank_live;
  logic        [TC_BANKS-1:0]                      sweep_live;
  logic        [TC_BANKS-1:0]                      done_here;

  logic                                            look;
  logic        [TC_BANKS-1:0]                      need;
  logic        [TC_BANKS-1:0]                      want;
  logic        [TC_BANKS-1:0]                      miss_able;
  logic        [  BANK_W:0][TC_BANKS-1:0][BANK_W:0] below;
  logic                                            misses_fit;
  logic        [TC_BANKS-1:0]                      miss_ready;
  logic        [TC_BANKS-1:0]                      miss_go;
  logic        [TC_BANKS-1:0]                      commit;

  logic        [   CTX_W-1:0]                      ctx;
  logic                                            rt;
  logic        [ QUEUE_W-1:0]                      queue;
  logic                                            stop;
  logic                                            lead_drop;
  logic                                            no_way;
  logic                                            way_wait_r;
  logic                                            yield;
  logic                                            complete;
  logic                                            go;
  logic                                            behind;
  logic                                            finish_ok;
  logic                                            finish;
  logic                                            park;
  logic        [ NUM_CTX-1:0]                      room_ok_r;
  logic        [ NUM_CTX-1:0]                      way_blocked_r;
  logic        [TC_BANKS-1:0]                      room_above;
  logic        [  ROOM_W-1:0]                      free_r;
  logic        [ NUM_CTX-1:0]                      line_live;

  // best-effort groups partly queued
  logic        [ NUM_CTX-1:0]                      partial_r;
  logic        [ NUM_CTX-1:0]                      shared_partial;
  logic                                            group_end;
  logic                                            hold_group;
  logic        [ NUM_CTX-1:0]                      own_limit;
  logic        [ NUM_CTX-1:0][LIMIT_W-1:0]         limit_age_r;
  logic        [ NUM_CTX-1:0]                      aside_r;
  logic        [ NUM_CTX-1:0]                      aside_ask;

  assign ctx = pass_r.slot.ctx;
  assign rt = !pass_r.slot.be;
  assign queue = pass_r.slot.be ? (QUEUE_BE + QUEUE_W'(ctx)) : QUEUE_W'(pass_r.slot.eye);
  assign o_ctx_stop = i_ctx_halted | clearing_r;
  assign o_ctx_clearing = clearing_r;

  // A best-effort pass that cannot finish leaves for its retry buffer, but
  // only while it holds no pin from an earlier cycle.
  assign finish_ok = go && !behind && !hold_group && (stop || lead_drop || complete);
  assign finish = valid_r && finish_ok;
  assign park = valid_r && !finish_ok && pass_r.slot.be && (done_r == '0)
      && (retry_r || i_retry_room[ctx]);
  assign o_ready = (!valid_r || finish || park || yield) && i_rst_n;

  // A display pass that found no replaceable way in its last cycle leaves
  // the stage to a retry that enters now, with the lines it has taken, and
  // comes back after it. The ways may be pinned by best-effort groups whose
  // remaining passes wait in their retry buffers, and those can only be
  // looked up here.
  assign yield = valid_r && rt && way_wait_r && no_way && !finish_ok && i_valid && i_retry;
  assign o_way_wait = way_wait_r;
  assign o_yield = yield;
  assign o_yield_done = done_r | commit;
  assign o_yield_lines = bank_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      retry_r <= 1'b0;
      done_r  <= '0;
      way_wait_r <= 1'b0;
    end else begin
      way_wait_r <= valid_r && !o_ready && rt && no_way;
      if (o_ready) begin
        valid_r <= i_valid;
        retry_r <= i_valid && i_retry;
        done_r  <= i_valid ? i_done : '0;
      end else begin
        done_r  <= done_r | commit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      pass_r <= i_pass;
      req_r  <= i_req;
    end
  end

  // Take the configuration a cycle late, so that no path through the compare
  // starts at it. A new way mask or cap applies from the following cycle.
  always_ff @(posedge i_clk) begin
    be_mshr_max_r <= i_glb.be_mshr_max;
    pass_way_mask_r <= i_ctx_cfg[(o_ready && i_valid) ? i_pass.slot.ctx : ctx].way_mask;
    for (int c = 0; c < NUM_CTX; c++) begin
      mshr_cap_r[c] <= i_ctx_cfg[c].mshr_cap;
      for (int d = 0; d < NUM_CTX; d++) begin
        share_way_r[d][c] <= ((i_ctx_cfg[c].way_mask & i_ctx_cfg[d].way_mask) != '0);
      end
    end
  end

  // follow the row pair of each eye
  assign pass_pair = pass_r.slot.y[COORD_W-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eye_pair_r <= '0;
    end else if (valid_r && rt && !pass_r.slot.bg) begin
      eye_pair_r[pass_r.slot.eye] <= pass_pair;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pair_moved[e] = valid_r && rt && !pass_r.slot.bg && (pass_r.slot.eye == e[0])
          && (pass_pair != eye_pair_r[e]);
    end
  end

  // line state of each bank
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_bank
    assign done_here[b] = i_done_valid && (i_done_bank == BANK_W'(b));

    slr_tcache_tag_bank u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_load        (o_ready && i_valid),
        .i_load_req    (i_req[b]),
        .i_load_eye    (i_pass.slot.eye),
        .i_load_be     (i_pass.slot.be),
        .i_load_line   (i_lines[b]),
        .i_want        (want[b]),
        .i_ctx         (ctx),
        .i_way_mask    (pass_way_mask_r),
        .i_pass_pair   (pass_pair),
        .i_pair_moved  (pair_moved),
        .i_eye_pair    (eye_pair_r),
        .o_hit         (hit[b]),
        .o_victim_found(victim_found[b]),
        .i_commit      (commit[b]),
        .i_park        (park),
        .o_commit_line (commit_line[b]),
        .o_line        (bank_line[b]),
        .i_done        (done_here[b]),
        .i_done_line   (i_done_line),
        .i_unpin       (i_unpin[b]),
        .i_unpin_line  (i_unpin_line[b]),
        .i_ctx_halted  (i_ctx_halted),
        .i_clearing    (clearing_r),
        .o_line_live   (bank_live[b]),
        .i_epoch       (i_be_epoch[ctx]),
        .o_hit_mark    (hit_mark[b]),
        .o_done_mark   (done_mark[b]),
        .o_done_owner  (done_owner[b]),
        .o_done_epoch  (done_epoch[b]),
        .i_sweep_active(i_sweep_active),
        .i_sweep_key   (i_sweep_key),
        .o_sweep_live  (sweep_live[b]),
        .o_line_state  (o_line_state[b])
    );
  end

  // Count free MSHRs a cycle ahead, less this cycle's allocations. Frees of
  // this cycle are left out, so the figure can only be low.
  always_ff @(posedge i_clk) begin
    logic [ROOM_W-1:0] used;

    used = ROOM_W'($countones(o_alloc));
    for (int c = 0; c < NUM_CTX; c++) begin
      used = used + ROOM_W'(i_mshr_count[c]);
    end
    if (!i_rst_n) begin
      free_r <= ROOM_W'(TC_MSHRS);
    end else begin
      free_r <= ROOM_W'(TC_MSHRS) - used;
    end
  end

  // Decide for each number of misses ahead whether one more fits every limit.
  // The limits are compared apart, so the bank compare meets one flag and no
  // chain that picks the smallest limit.
  always_comb begin
    logic signed [ROOM_W-1:0] cap_room;
    logic signed [ROOM_W-1:0] be_room;
    logic signed [ROOM_W-1:0] spare;
    logic signed [ROOM_W-1:0] count;
    logic                     reserve;
    logic                     rd_wait;

    cap_room = $signed(ROOM_W'(mshr_cap_r[ctx])) - $signed(ROOM_W'(i_mshr_count[ctx]));
    be_room = $signed(ROOM_W'(be_mshr_max_r)) - $signed(ROOM_W'(i_mshr_be_count));

    // leave the last free MSHRs to real-time contexts that are not limited
    spare = $signed(free_r) - $signed(ROOM_W'(MSHR_RT_RESERVE));
    reserve = rt && i_reserve_limited[ctx];

    // wait for the read queue of a throttled context
    rd_wait = !i_ctx_rd_ok[ctx] && (!rt || i_bucket_recent[ctx]);

    for (int k = 0; k < TC_BANKS; k++) begin
      count = $signed(ROOM_W'(k));
      room_above[k] = (count < cap_room) && (rt || (count < be_room))
          && (!reserve || (count < spare)) && (k < int'(i_mshr_offers)) && !rd_wait;
    end
  end

  // commit hits, and misses in bank order while the room lasts
  always_comb begin
    // keep a context's order behind its retry buffer
    behind = pass_r.slot.be && !retry_r && i_retry_held[ctx];
    stop = o_ctx_stop[ctx] && !pass_r.slot.bg;

    // Release on either eye's flag, because a held pass of one eye holds the
    // other eye's passes behind it in this stage.
    lead_drop = rt && !pass_r.slot.bg && (i_lead_low != '0) && i_ctx_held[ctx];
    hold_group = pass_r.slot.be && !stop && !group_end && shared_partial[ctx];
    go = i_queue_room[queue];
    look = valid_r && !behind && !hold_group;
    want = look ? need : '0;
    no_way = (want & ~hit & ~victim_found) != '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      miss_ready[b] = want[b] && !hit[b] && victim_found[b];
      miss_able[b] = need[b] && !hit[b] && victim_found[b];
    end

    // Count the ready misses below each bank, doubling the span at each
    // step, so every count takes four adds rather than a chain of banks.
    // The counts leave out the context flags, which gate the result.
    below = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      below[0][b] = (b > 0) ? (BANK_W + 1)'(miss_able[b-1]) : '0;
    end
    for (int j = 1; j <= BANK_W; j++) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        below[j][b] = below[j-1][b];
        if (b > (1 << (j - 1))) begin
          below[j][b] = below[j-1][b] + below[j-1][b-(1<<(j-1))];
        end
      end
    end

    // A miss goes when fewer ready misses than the room and the MSHR offers
    // lie in lower banks.
    misses_fit = 1'b1;
    for (int b = 0; b < TC_BANKS; b++) begin
      miss_go[b] = miss_able[b] && room_above[below[BANK_W][b][BANK_W-1:0]] && look && go
          && !stop;
      commit[b] = (want[b] && hit[b] && go && !stop) || miss_go[b];
      if (miss_able[b] && !room_above[below[BANK_W][b][BANK_W-1:0]]) begin
        misses_fit = 1'b0;
      end
    end
  end

  // The pass has every line once each bank it still wants hits or takes a
  // miss. This is found beside the commits rather than from them.
  assign need = pass_r.bank_used & ~done_r;
  assign complete = (need == '0)
      || (look && go && !stop && ((need & ~hit & ~victim_found) == '0) && misses_fit);

  // request MSHRs
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      o_alloc[b] = miss_go[b];
      o_alloc_info[b].bank = BANK_W'(b);
      o_alloc_info[b].line = commit_line[b];
      o_alloc_info[b].tx = {req_r[b].tag.txh, b[3:2]};
      o_alloc_info[b].ty = {req_r[b].tag.tyh, b[1:0]};
      o_alloc_info[b].eye = pass_r.slot.eye;
      o_alloc_info[b].bind_bank = pass_r.slot.bind_bank;
      o_alloc_info[b].layer = pass_r.slot.layer;
      o_alloc_info[b].plane = req_r[b].tag.plane;
      o_alloc_info[b].ctx = ctx;
      o_alloc_info[b].rt = rt;
      o_alloc_info[b].row1 = req_r[b].row1;
    end
  end

  // push the finished pass
  always_comb begin
    o_push = finish;
    o_push_queue = queue;
    o_push_entry = pass_r;
    o_push_entry.fill = pass_r.fill || stop || !complete;
    o_push_entry.bank_used = pass_r.bank_used & (done_r | commit);
    o_push_entry.bank_line = bank_line;
  end

  // send a parked pass to its retry buffer, or leave a retried one at its head
  assign o_park = park && !retry_r;
  assign o_park_entry = '{pass: pass_r, req: req_r};
  assign o_retry_pop = finish && retry_r;

  always_comb begin
    o_retry_busy = '0;
    o_retry_busy[ctx] = valid_r && retry_r;
  end

  // A retry is worth a compare cycle only once its context has room again
  // and no group of another context holds its ways half queued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_ok_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        room_ok_r[c] <= o_ctx_stop[c] || (i_ctx_rd_ok[c]
            && (i_mshr_count[c] < mshr_cap_r[c])
            && (i_mshr_be_count < be_mshr_max_r)
            && i_queue_room[int'(QUEUE_BE)+c] && !shared_partial[c]);
      end
    end
  end

  assign o_room_ok = room_ok_r;

  // Let one best-effort group at a time be partly queued on any shared way.
  // Partly queued groups of contexts with overlapping way masks can pin each
  // other's ways for good, and a staging region frees only one of them. So
  // a pass that would start or continue a group while another context on a
  // shared way has one partly queued takes no line and parks. The group that
  // holds the ways then waits only on whole groups, display passes and its
  // own pins, which staging frees. A group set aside in its own staging
  // region no longer holds the others, because its pins go as its lines fill.
  assign group_end = pass_r.last && pass_r.slot.last;

  always_comb begin
    for (int d = 0; d < NUM_CTX; d++) begin
      shared_partial[d] = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((c != d) && partial_r[c] && !aside_r[c] && share_way_r[d][c]) begin
          shared_partial[d] = !partial_r[d];
        end
      end
    end
  end

  // track groups pushed in part
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (o_ctx_stop[c]) begin
          partial_r[c] <= 1'b0;
        end else if (finish && pass_r.slot.be && (ctx == c[CTX_W-1:0])) begin
          partial_r[c] <= !group_end;
        end
      end
    end
  end

  // count the cycles each partly queued group waits on its own limits
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      own_limit[c] = !i_ctx_rd_ok[c] || (i_mshr_count[c] >= mshr_cap_r[c])
          || !i_queue_room[int'(QUEUE_BE)+c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_age_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!partial_r[c] || o_ctx_stop[c]) begin
          limit_age_r[c] <= '0;
        end else if (own_limit[c] && (limit_age_r[c] != LIMIT_W'(ASIDE_WAIT))) begin
          limit_age_r[c] <= limit_age_r[c] + 1'b1;
        end
      end
    end
  end

  // Ask for a staging region for one group at a time whose context has
  // waited 64 cycles in all on its own bucket, caps or queue. The count is
  // not reset when the limit lifts, because a bucket lets one fill go now
  // and then. Its remaining passes
  // are then staged as their lines fill, so the other contexts go on beside
  // it. A second such group keeps holding the others, because the second
  // region must stay free for the groups that staging has to unblock.
  always_comb begin
    logic found;

    found = 1'b0;
    aside_ask = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!found && partial_r[c] && (limit_age_r[c] == LIMIT_W'(ASIDE_WAIT)) && !o_ctx_stop[c]) begin
        found = 1'b1;
        if ((aside_r == '0) && ((i_aside & ~(NUM_CTX'(1) << c)) == '0)) begin
          aside_ask[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aside_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        aside_r[c] <= partial_r[c] && !o_ctx_stop[c] && (aside_r[c] || (aside_ask[c] && i_aside[c]));
      end
    end
  end

  assign o_aside_want = aside_r | aside_ask;

  // flag contexts whose last pass found every way of a set pinned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_blocked_r <= '0;
    end else if (valid_r && pass_r.slot.be) begin
      if (finish) begin
        way_blocked_r[ctx] <= 1'b0;
      end else if (park && ((want & ~hit & ~victim_found) != '0)) begin
        way_blocked_r[ctx] <= 1'b1;
      end
    end
  end

  assign o_way_blocked = way_blocked_r;

  // clear contexts once they hold no line
  always_comb begin
    line_live = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      line_live = line_live | bank_live[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= '0;
    end else begin
      clearing_r <= i_ctx_clear | (clearing_r & line_live);
    end
  end

  // Count marks beside the commits. Every miss that goes marks its line, so
  // the misses mark as many lines as are ready or as the room allows.
  always_comb begin
    logic [MARK_CNT_W-1:0] hit_marks;
    logic [MARK_CNT_W-1:0] room_marks;
    logic [MARK_CNT_W-1:0] all_marks;
    logic [  TC_BANKS:0]   room_ends;

    hit_marks = MARK_CNT_W'($countones(need & hit & hit_mark));
    // the room flags count up from zero, so the room is the last one set
    room_ends = {1'b0, room_above};
    room_marks = '0;
    for (int k = 0; k < TC_BANKS; k++) begin
      if (room_ends[k] && !room_ends[k+1]) begin
        room_marks = room_marks | MARK_CNT_W'(k + 1);
      end
    end
    all_marks = MARK_CNT_W'($countones((need & hit & hit_mark) | miss_able));
    o_mark_count = '0;
    if (pass_r.slot.be && look && !park && go && !stop) begin
      o_mark_count = misses_fit ? all_marks : (hit_marks + room_marks);
    end
  end

  // unmark completed lines
  assign o_mark_ctx = ctx;
  assign o_unmark = i_done_valid && done_mark[i_done_bank];
  assign o_unmark_ctx = done_owner[i_done_bank];
  assign o_unmark_epoch = done_epoch[i_done_bank];

  // flag swept lines still held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_lines_r <= 1'b0;
    end else begin
      sweep_lines_r <= (sweep_live != '0);
    end
  end

  assign o_sweep_lines = sweep_lines_r;

  // flag a pass in this stage that carries the swept key
  always_comb begin
    o_key_busy = 1'b0;
    for (int b = 0; b < TC_BANKS; b++) begin
      if (valid_r && pass_r.bank_used[b] && (req_r[b].tag.surface == i_sweep_key)) begin
        o_key_busy = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [TC_BANKS-1:0] mark;

  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      mark[b] = commit[b] && !park && pass_r.slot.be && (!hit[b] || hit_mark[b]);
    end
  end

  a_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    complete == (((done_r | commit) & pass_r.bank_used) == pass_r.bank_used));
  a_mark_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_mark_count) == $countones(mark));

  logic signed [ROOM_W-1:0] room;
  logic                     room_differs;

  // find the MSHR room of the context as the smallest of its limits
  always_comb begin
    logic signed [ROOM_W-1:0] be_room;
    logic signed [ROOM_W-1:0] spare;

    room = $signed(ROOM_W'(mshr_cap_r[ctx])) - $signed(ROOM_W'(i_mshr_count[ctx]));
    be_room = $signed(ROOM_W'(be_mshr_max_r)) - $signed(ROOM_W'(i_mshr_be_count));
    if (!rt && (be_room < room)) begin
      room = be_room;
    end
    spare = $signed(free_r) - $signed(ROOM_W'(MSHR_RT_RESERVE));
    if (rt && i_reserve_limited[ctx] && (spare < room)) begin
      room = spare;
    end
    if (!i_ctx_rd_ok[ctx] && (!rt || i_bucket_recent[ctx])) begin
      room = '0;
    end
    room_differs = 1'b0;
    for (int k = 0; k < TC_BANKS; k++) begin
      if (room_above[k] != (($signed(ROOM_W'(k)) < room) && (k < int'(i_mshr_offers)))) begin
        room_differs = 1'b1;
      end
    end
  end

  a_room_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> !room_differs);
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(miss_go) <= int'(i_mshr_offers));
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (miss_go & ~miss_ready) == '0);
  a_no_double_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit & ~hit & ~miss_go) == '0);
  a_hold_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r && hold_group) |-> (commit == '0));
  a_one_aside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(aside_r));
  a_aside_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aside_r & ~i_aside) == '0);
  a_yield_to_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) yield |-> (i_valid && i_retry && rt));
`endif

endmodule
