// Texel cache tags, line state and allocation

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
    input  logic     [NUM_CTX-1:0] i_ctx_limited,
    input  logic     [NUM_CTX-1:0] i_held_limited,
    output logic     [NUM_CTX-1:0] o_ctx_stop,
    output logic     [NUM_CTX-1:0] o_ctx_clearing,

    // pass from line selection or from a retry buffer
    input  logic                     i_valid,
    output logic                     o_ready,
    input  qentry_t                  i_pass,
    input  bank_req_t [TC_BANKS-1:0] i_req,
    input  logic                     i_retry,

    // best-effort retry buffers
    input  logic    [NUM_CTX-1:0] i_retry_room,
    input  logic    [NUM_CTX-1:0] i_retry_held,
    output logic                  o_park,
    output lookup_t               o_park_entry,
    output logic                  o_retry_pop,
    output logic    [NUM_CTX-1:0] o_retry_busy,
    output logic    [NUM_CTX-1:0] o_room_ok,
    output logic    [NUM_CTX-1:0] o_way_blocked,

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

  localparam int KEY_W = 3 + WAY_W;
  localparam int PAIR_W = COORD_W - 1;
  localparam int ROOM_W = MSHR_W + 3;

  // pass in the tag stage
  logic                                                               valid_r;
  logic                                                               fresh_r;
  logic                                                               retry_r;
  qentry_t                                                            pass_r;
  bank_req_t   [TC_BANKS-1:0]                                         req_r;
  logic        [TC_BANKS-1:0]                                         done_r;
  logic        [TC_BANKS-1:0][ TAG_ROW_W-1:0]                         held_r;
  logic        [TC_BANKS-1:0][    LINE_W-1:0]                         line_r;

  // previous tag writes, for rows read in the same cycle
  logic        [TC_BANKS-1:0]                                         wr_prev_r;
  logic        [TC_BANKS-1:0][     SET_W-1:0]                         wr_prev_set_r;
  logic        [TC_BANKS-1:0][ TAG_ROW_W-1:0]                         wr_prev_row_r;

  // line state
  line_state_e [TC_BANKS-1:0][BANK_LINES-1:0]                         state_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0][  CTX_W-1:0]            owner_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0][  PIN_W-1:0]            pins_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         reuse_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         eye_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         be_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         pair_odd_r;
  logic        [NUM_EYES-1:0][    PAIR_W-1:0]                         eye_pair_r;
  logic        [    PAIR_W-1:0]                                       pass_pair;
  logic        [NUM_EYES-1:0]                                         pair_moved;
  logic        [NUM_EYES-1:0]                                         pair_step;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         aged;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         kept_pair;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0][        7:0]            key_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         mark_r;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0][    EPOCH_W-1:0]        mark_epoch_r;
  logic        [TC_BANKS-1:0]                                         mark;
  logic        [TC_BANKS-1:0][BANK_LINES-1:0]                         swept;
  logic                                                               sweep_lines_r;
  logic        [TC_BANKS-1:0][ BANK_SETS-1:0][TC_WAYS-1:0][WAY_W-1:0] age_r;
  logic        [ NUM_CTX-1:0]                                         clearing_r;

  logic        [TC_BANKS-1:0][ TAG_ROW_W-1:0]                         ram_row;
  logic        [TC_BANKS-1:0][ TAG_ROW_W-1:0]                         row;
  logic        [TC_BANKS-1:0]                                         hit;
  logic        [TC_BANKS-1:0][     WAY_W-1:0]                         hit_way;
  logic        [TC_BANKS-1:0]                                         victim_found;
  logic        [TC_BANKS-1:0][     WAY_W-1:0]                         victim_way;
  logic        [TC_BANKS-1:0]                                         want;
  logic        [TC_BANKS-1:0]                                         miss_ready;
  logic        [TC_BANKS-1:0]                                         miss_go;
  logic        [TC_BANKS-1:0]                                         commit;
  logic        [TC_BANKS-1:0][     WAY_W-1:0]                         commit_way;
  logic        [TC_BANKS-1:0][    LINE_W-1:0]                         commit_line;
  logic        [TC_BANKS-1:0]                                         tag_we;
  logic        [TC_BANKS-1:0][ TAG_ROW_W-1:0]                         tag_wdata;

  logic        [   CTX_W-1:0]                                         ctx;
  logic                                                               rt;
  logic        [ QUEUE_W-1:0]                                         queue;
  logic                                                               stop;
  logic                                                               lead_drop;
  logic                                                               complete;
  logic                                                               go;
  logic                                                               behind;
  logic                                                               finish_ok;
  logic                                                               finish;
  logic                                                               park;
  logic        [ NUM_CTX-1:0]                                         room_ok_r;
  logic        [ NUM_CTX-1:0]                                         way_blocked_r;
  logic signed [  ROOM_W-1:0]                                         room;
  logic        [  ROOM_W-1:0]                                         free_r;
  logic        [ NUM_CTX-1:0]                                         line_live;

  assign ctx = pass_r.slot.ctx;
  assign rt = !pass_r.slot.be;
  assign queue = pass_r.slot.be ? (QUEUE_BE + QUEUE_W'(ctx)) : QUEUE_W'(pass_r.slot.eye);
  assign o_ctx_stop = i_ctx_halted | clearing_r;
  assign o_ctx_clearing = clearing_r;
  assign o_line_state = state_r;

  // read tag rows for the pass behind
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_tag_ram
    slr_ram_1r1w #(
        .DEPTH(BANK_SETS),
        .WIDTH(TAG_ROW_W)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_we   (tag_we[b]),
        .i_waddr(req_r[b].set),
        .i_wdata(tag_wdata[b]),
        .i_re   (1'b1),
        .i_raddr(i_req[b].set),
        .o_rdata(ram_row[b])
    );
  end

  // A best-effort pass that cannot finish leaves for its retry buffer, but
  // only while it holds no pin from an earlier cycle.
  assign complete = (((done_r | commit) & pass_r.bank_used) == pass_r.bank_used);
  assign finish_ok = go && !behind && (stop || lead_drop || complete);
  assign finish = valid_r && finish_ok;
  assign park = valid_r && !finish_ok && pass_r.slot.be && (done_r == '0)
      && (retry_r || i_retry_room[ctx]);
  assign o_ready = (!valid_r || finish || park) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      fresh_r <= 1'b0;
      retry_r <= 1'b0;
      done_r  <= '0;
    end else begin
      if (o_ready) begin
        valid_r <= i_valid;
        fresh_r <= i_valid;
        retry_r <= i_valid && i_retry;
        done_r  <= '0;
      end else begin
        fresh_r <= 1'b0;
        done_r  <= done_r | commit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      pass_r <= i_pass;
      req_r  <= i_req;
    end
    held_r <= row;
  end

  // The RAM returns a row without the write of the cycle it was read in, so
  // the first cycle of a pass takes that write from the copy kept here. A
  // stalled pass keeps its rows, which stay current because only this stage
  // writes tags and a bank it has not committed is never written meanwhile.
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (!fresh_r) begin
        row[b] = held_r[b];
      end else if (wr_prev_r[b] && (wr_prev_set_r[b] == req_r[b].set)) begin
        row[b] = wr_prev_row_r[b];
      end else begin
        row[b] = ram_row[b];
      end
    end
  end

  // compare ways and pick a victim
  always_comb begin
    logic      [LINE_W-1:0] line;
    logic      [ KEY_W-1:0] key;
    logic      [ KEY_W-1:0] best;
    line_tag_t              way_tag;
    logic                   kept;

    key  = '0;
    kept = 1'b0;
    for (int b = 0; b < TC_BANKS; b++) begin
      hit[b] = 1'b0;
      hit_way[b] = '0;
      victim_found[b] = 1'b0;
      victim_way[b] = '0;
      best = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        line = {req_r[b].set, w[WAY_W-1:0]};
        way_tag = row[b][w*LINE_TAG_W+:LINE_TAG_W];
        if (((state_r[b][line] == LINE_VALID) || (state_r[b][line] == LINE_PENDING))
            && (way_tag == req_r[b].tag)) begin
          hit[b] = 1'b1;
          hit_way[b] = w[WAY_W-1:0];
        end

        // Take invalid lines, then unpredicted ones oldest first, then kept
        // best-effort lines. Kept display lines go newest first, this eye's
        // ahead of the other eye's, because the oldest one is needed soonest
        // and LRU would evict every line just before its reuse.
        if (i_ctx_cfg[ctx].way_mask[w] && (state_r[b][line] != LINE_PENDING)
            && (pins_r[b][line] == '0)) begin
          kept = reuse_r[b][line];
          if (state_r[b][line] == LINE_INVALID) begin
            key = {3'd5, age_r[b][req_r[b].set][w]};
          end else if (!kept) begin
            key = {3'd4, age_r[b][req_r[b].set][w]};
          end else if (be_r[b][line]) begin
            key = {3'd3, age_r[b][req_r[b].set][w]};
          end else if (rt && (eye_r[b][line] == pass_r.slot.eye)) begin
            key = {3'd2, ~age_r[b][req_r[b].set][w]};
          end else begin
            key = {3'd1, ~age_r[b][req_r[b].set][w]};
          end
          if (!victim_found[b] || (key > best)) begin
            victim_found[b] = 1'b1;
            victim_way[b] = w[WAY_W-1:0];
            best = key;
          end
        end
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

  // Release a display line's prediction as soon as its eye is two row pairs
  // past the line's last use. A line records only the parity of that row
  // pair, which is enough while its eye steps one row pair at a time, so
  // any other move of the eye (a new frame, skipped row pairs) releases
  // every display line of the eye.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pair_moved[e] = valid_r && rt && !pass_r.slot.bg && (pass_r.slot.eye == e[0])
          && (pass_pair != eye_pair_r[e]);
      pair_step[e] = (pass_pair == eye_pair_r[e] + PAIR_W'(1));
    end
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        aged[b][l] = !be_r[b][l] && pair_moved[eye_r[b][l]]
            && (!pair_step[eye_r[b][l]] || (pair_odd_r[b][l] == pass_pair[0]));
      end
    end
  end

  // A display line keeps a prediction made earlier in the same row pair of
  // its eye, because the next pass to touch it may lie beside the pass that
  // will use it again.
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        kept_pair[b][l] = reuse_r[b][l] && !aged[b][l] && rt && !be_r[b][l]
            && (eye_r[b][l] == pass_r.slot.eye) && (pair_odd_r[b][l] == pass_pair[0]);
      end
    end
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

  // find the MSHR room of the context
  always_comb begin
    logic signed [ROOM_W-1:0] be_room;
    logic signed [ROOM_W-1:0] spare;

    room = $signed(ROOM_W'(i_ctx_cfg[ctx].mshr_cap)) - $signed(ROOM_W'(i_mshr_count[ctx]));
    be_room = $signed(ROOM_W'(i_glb.be_mshr_max)) - $signed(ROOM_W'(i_mshr_be_count));
    if (!rt && (be_room < room)) begin
      room = be_room;
    end

    // leave the last free MSHRs to real-time contexts that are not limited
    spare = $signed(free_r) - $signed(ROOM_W'(MSHR_RT_RESERVE));
    if (rt && i_held_limited[ctx] && (spare < room)) begin
      room = spare;
    end
    if (!rt && !i_ctx_rd_ok[ctx]) begin
      room = '0;
    end
  end

  // commit hits, and misses in bank order while the room lasts
  always_comb begin
    logic signed [ROOM_W-1:0] ahead;

    // keep a context's order behind its retry buffer
    behind = pass_r.slot.be && !retry_r && i_retry_held[ctx];
    stop = o_ctx_stop[ctx] && !pass_r.slot.bg;
    lead_drop = rt && !pass_r.slot.bg && i_lead_low[pass_r.slot.eye] && i_ctx_limited[ctx];
    go = i_queue_room[queue];
    want = (valid_r && !behind) ? (pass_r.bank_used & ~done_r) : '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      miss_ready[b] = want[b] && !hit[b] && victim_found[b];
    end

    // A miss goes when fewer ready misses than the room and the MSHR offers
    // lie in lower banks, counted in parallel rather than as a chain.
    for (int b = 0; b < TC_BANKS; b++) begin
      ahead = '0;
      for (int a = 0; a < b; a++) begin
        ahead = ahead + $signed(ROOM_W'(miss_ready[a]));
      end
      miss_go[b] = miss_ready[b] && (ahead < room) && (ahead < $signed(ROOM_W'(i_mshr_offers)))
          && go && !stop;
      commit[b] = (want[b] && hit[b] && go && !stop) || miss_go[b];
      commit_way[b] = hit[b] ? hit_way[b] : victim_way[b];
      commit_line[b] = {req_r[b].set, commit_way[b]};
    end
  end

  // write tags of new lines
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      tag_we[b] = miss_go[b];
      tag_wdata[b] = row[b];
      tag_wdata[b][int'(victim_way[b])*LINE_TAG_W+:LINE_TAG_W] = req_r[b].tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_prev_r <= '0;
    end else begin
      wr_prev_r <= tag_we;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      wr_prev_set_r[b] <= req_r[b].set;
      wr_prev_row_r[b] <= tag_wdata[b];
    end
  end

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
      o_alloc_info[b].contig = 1'b0;
    end
  end

  // push the finished pass
  always_comb begin
    o_push = finish;
    o_push_queue = queue;
    o_push_entry = pass_r;
    o_push_entry.fill = pass_r.fill || stop || !complete;
    o_push_entry.bank_used = pass_r.bank_used & (done_r | commit);
    for (int b = 0; b < TC_BANKS; b++) begin
      o_push_entry.bank_line[b] = commit[b] ? commit_line[b] : line_r[b];
    end
  end

  // send a parked pass to its retry buffer, or leave a retried one at its head
  assign o_park = park && !retry_r;
  assign o_park_entry = '{pass: pass_r, req: req_r};
  assign o_retry_pop = finish && retry_r;

  always_comb begin
    o_retry_busy = '0;
    o_retry_busy[ctx] = valid_r && retry_r;
  end

  // A retry is worth a compare cycle only once its context has room again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_ok_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        room_ok_r[c] <= o_ctx_stop[c] || (i_ctx_rd_ok[c]
            && (i_mshr_count[c] < i_ctx_cfg[c].mshr_cap)
            && (i_mshr_be_count < i_glb.be_mshr_max)
            && i_queue_room[int'(QUEUE_BE)+c]);
      end
    end
  end

  assign o_room_ok = room_ok_r;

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

  // remember the line of each committed bank
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (commit[b]) begin
        line_r[b] <= commit_line[b];
      end
    end
  end

  // find contexts that still hold lines
  always_comb begin
    line_live = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        if (state_r[b][l] != LINE_INVALID) begin
          line_live[owner_r[b][l]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= '0;
    end else begin
      clearing_r <= i_ctx_clear | (clearing_r & line_live);
    end
  end

  // Mark a line when a best-effort pass pins it while it is pending. Only
  // the first pin marks it, and that pin comes from the context's oldest
  // group that needs the line, so the mark names the epoch to wait for.
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      mark[b] = commit[b] && !park && pass_r.slot.be
          && (!hit[b] || ((state_r[b][commit_line[b]] == LINE_PENDING)
                          && !mark_r[b][commit_line[b]]
                          && !(i_done_valid && (i_done_bank == b[BANK_W-1:0])
                               && (i_done_line == commit_line[b]))));
    end
  end

  assign o_mark_count = MARK_CNT_W'($countones(mark));
  assign o_mark_ctx = ctx;
  assign o_unmark = i_done_valid && mark_r[i_done_bank][i_done_line];
  assign o_unmark_ctx = owner_r[i_done_bank][i_done_line];
  assign o_unmark_epoch = mark_epoch_r[i_done_bank][i_done_line];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      for (int b = 0; b < TC_BANKS; b++) begin
        for (int l = 0; l < BANK_LINES; l++) begin
          if (mark[b] && (commit_line[b] == l[LINE_W-1:0])) begin
            mark_r[b][l] <= 1'b1;
          end else if (state_r[b][l] != LINE_PENDING) begin
            mark_r[b][l] <= 1'b0;
          end else if (i_done_valid && (i_done_bank == b[BANK_W-1:0])
                       && (i_done_line == l[LINE_W-1:0])) begin
            mark_r[b][l] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (mark[b]) begin
        mark_epoch_r[b][commit_line[b]] <= i_be_epoch[ctx];
      end
    end
  end

  // update line state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        for (int l = 0; l < BANK_LINES; l++) begin
          state_r[b][l] <= LINE_INVALID;
          owner_r[b][l] <= '0;
          pins_r[b][l]  <= '0;
          reuse_r[b][l] <= 1'b0;
          eye_r[b][l]   <= 1'b0;
          be_r[b][l]    <= 1'b0;
          pair_odd_r[b][l] <= 1'b0;
        end
      end
    end else begin
      for (int b = 0; b < TC_BANKS; b++) begin
        for (int l = 0; l < BANK_LINES; l++) begin
          logic here;
          logic touch;
          logic release_pin;

          // A parked pass keeps its allocations but takes no pin.
          here = commit[b] && (commit_line[b] == l[LINE_W-1:0]);
          touch = here && !park;
          release_pin = i_unpin[b] && (i_unpin_line[b] == l[LINE_W-1:0]);
          pins_r[b][l] <= pins_r[b][l] + PIN_W'(touch) - PIN_W'(release_pin);
          if (touch) begin
            reuse_r[b][l] <= req_r[b].reuse || kept_pair[b][l];
            eye_r[b][l]   <= pass_r.slot.eye;
            be_r[b][l]    <= pass_r.slot.be;
            pair_odd_r[b][l] <= pass_pair[0];
          end else if (aged[b][l]) begin
            reuse_r[b][l] <= 1'b0;
          end

          if (here && !hit[b]) begin
            state_r[b][l] <= LINE_PENDING;
            owner_r[b][l] <= ctx;
          end else if (swept[b][l] && !here && (pins_r[b][l] == '0)
                       && (state_r[b][l] == LINE_VALID)) begin
            state_r[b][l] <= LINE_INVALID;
          end else if (i_done_valid && (i_done_bank == b[BANK_W-1:0])
                       && (i_done_line == l[LINE_W-1:0])) begin
            state_r[b][l] <= LINE_VALID;
          end else if ((state_r[b][l] == LINE_PENDING) && i_ctx_halted[owner_r[b][l]]) begin
            // drop a pending line of a halted context with its MSHR
            state_r[b][l] <= LINE_INVALID;
          end else if (clearing_r[owner_r[b][l]] && !touch && (pins_r[b][l] == '0)
                       && (state_r[b][l] == LINE_VALID)) begin
            state_r[b][l] <= LINE_INVALID;
          end
        end
      end
    end
  end

  // keep the surface key of every line
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        if (commit[b] && !hit[b] && (commit_line[b] == l[LINE_W-1:0])) begin
          key_r[b][l] <= req_r[b].tag.surface;
        end
      end
    end
  end

  // find lines of the swept key, in any state
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        swept[b][l] = i_sweep_active && (key_r[b][l] == i_sweep_key);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic any;

    any = 1'b0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        any = any || (swept[b][l] && (state_r[b][l] != LINE_INVALID));
      end
    end
    if (!i_rst_n) begin
      sweep_lines_r <= 1'b0;
    end else begin
      sweep_lines_r <= any;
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

  // age the ways, a permutation in every set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        for (int s = 0; s < BANK_SETS; s++) begin
          for (int w = 0; w < TC_WAYS; w++) begin
            age_r[b][s][w] <= w[WAY_W-1:0];
          end
        end
      end
    end else begin
      for (int b = 0; b < TC_BANKS; b++) begin
        if (commit[b]) begin
          for (int w = 0; w < TC_WAYS; w++) begin
            if (w[WAY_W-1:0] == commit_way[b]) begin
              age_r[b][req_r[b].set][w] <= '0;
            end else if (age_r[b][req_r[b].set][w] < age_r[b][req_r[b].set][commit_way[b]]) begin
              age_r[b][req_r[b].set][w] <= age_r[b][req_r[b].set][w] + 1'b1;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [TC_BANKS-1:0] unpin_zero;
  logic [TC_BANKS-1:0] row_stale;
  logic [TC_BANKS-1:0] line_twice;
  logic [TC_BANKS-1:0][BANK_SETS-1:0][TAG_ROW_W-1:0] shadow_r;
  logic [TC_BANKS-1:0][BANK_LINES-1:0][PAIR_W-1:0] pair_shadow_r;
  logic kept_far;

  // keep the whole row pair of each line's last use
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (commit[b] && !park) begin
        pair_shadow_r[b][commit_line[b]] <= pass_pair;
      end
    end
  end

  always_comb begin
    kept_far = 1'b0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        if (reuse_r[b][l] && !be_r[b][l]
            && ((eye_pair_r[eye_r[b][l]] - pair_shadow_r[b][l]) > PAIR_W'(1))) begin
          kept_far = 1'b1;
        end
      end
    end
  end

  a_kept_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kept_far);

  // copy the tag RAMs in flops to check the rows the compare uses
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TC_BANKS; b++) begin
      if (tag_we[b]) begin
        shadow_r[b][req_r[b].set] <= tag_wdata[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      row_stale[b] = 1'b0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (want[b] && (state_r[b][{req_r[b].set, w[WAY_W-1:0]}] inside {LINE_VALID, LINE_PENDING})
            && (row[b][w*LINE_TAG_W+:LINE_TAG_W]
                != shadow_r[b][req_r[b].set][w*LINE_TAG_W+:LINE_TAG_W])) begin
          row_stale[b] = 1'b1;
        end
      end
      line_twice[b] = 1'b0;
      for (int v = 0; v < TC_WAYS; v++) begin
        for (int w = v + 1; w < TC_WAYS; w++) begin
          if ((state_r[b][{req_r[b].set, WAY_W'(v)}] inside {LINE_VALID, LINE_PENDING})
              && (state_r[b][{req_r[b].set, w[WAY_W-1:0]}] inside {LINE_VALID, LINE_PENDING})
              && (row[b][v*LINE_TAG_W+:LINE_TAG_W] == row[b][w*LINE_TAG_W+:LINE_TAG_W])) begin
            line_twice[b] = want[b];
          end
        end
      end
    end
  end

  a_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_stale == '0);
  a_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_twice == '0);

  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      unpin_zero[b] = i_unpin[b] && (pins_r[b][i_unpin_line[b]] == '0);
    end
  end

  a_pin_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_zero == '0);
  a_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> (state_r[i_done_bank][i_done_line] == LINE_PENDING));
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(miss_go) <= int'(i_mshr_offers));
  a_no_double_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit & ~hit & ~miss_go) == '0);
`endif

endmodule
