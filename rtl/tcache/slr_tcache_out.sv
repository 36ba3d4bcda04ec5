// Texel cache data read and output order

module slr_tcache_out
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [ NUM_CTX-1:0] i_ctx_halted,
    input  logic [NUM_EYES-1:0] i_lead_low,
    input  logic [ NUM_CTX-1:0] i_ctx_held,
    input  logic [ NUM_CTX-1:0] i_be_ready,
    input  logic [ NUM_CTX-1:0] i_way_blocked,
    input  logic [ NUM_CTX-1:0] i_aside_want,
    output logic [ NUM_CTX-1:0] o_aside,

    // queue heads
    input  logic    [NUM_QUEUES-1:0] i_head_valid,
    input  qentry_t [NUM_QUEUES-1:0] i_head,
    input  qentry_t [NUM_QUEUES-1:0] i_head_next,
    output logic    [NUM_QUEUES-1:0] o_pop,
    output logic                     o_pop_be_end,
    output logic    [     CTX_W-1:0] o_pop_be_ctx,

    // line state, completions and pins
    input  line_state_e [TC_BANKS-1:0][BANK_LINES-1:0] i_line_state,
    input  logic                                       i_done_valid,
    input  logic        [  BANK_W-1:0]                 i_done_bank,
    input  logic        [  LINE_W-1:0]                 i_done_line,
    output logic        [TC_BANKS-1:0]                 o_unpin,
    output logic        [TC_BANKS-1:0][    LINE_W-1:0] o_unpin_line,

    // data banks
    output logic [TC_BANKS-1:0]                        o_re,
    output logic [TC_BANKS-1:0][LINE_W-1:0]            o_raddr,
    input  logic [TC_BANKS-1:0][       1:0][ROW_W-1:0] i_rdata,

    output logic     o_out_valid,
    input  logic     i_out_ready,
    output tex_out_t o_out
);


  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int STAGE_W = $clog2(STAGE_DEPTH);
  localparam int REGIONS = 2;
  localparam int STREAMS = NUM_EYES + 1;
  localparam int STREAM_W = $clog2(STREAMS);

  // line checks
  logic     [  TC_BANKS-1:0][BANK_LINES-1:0]              line_valid;
  logic     [NUM_QUEUES-1:0][  TC_BANKS-1:0]              next_wait;
  logic     [NUM_QUEUES-1:0][  TC_BANKS-1:0]              head_filled;
  logic     [NUM_QUEUES-1:0][  TC_BANKS-1:0]              head_wait_r;
  logic                                                   done_valid_r;
  logic     [    BANK_W-1:0]                              done_bank_r;
  logic     [    LINE_W-1:0]                              done_line_r;
  logic     [NUM_QUEUES-1:0]                              lines_ok;

  // queue choice
  logic     [NUM_QUEUES-1:0]                              ready;
  logic     [NUM_QUEUES-1:0]                              release_fill;
  logic                                                   locked_r;
  logic     [   QUEUE_W-1:0]                              lock_queue_r;
  logic                                                   last_eye_r;
  logic     [     CTX_W-1:0]                              be_ptr_r;
  logic     [   NUM_CTX-1:0]                              be_cand;
  logic     [   NUM_CTX-1:0]                              be_grant;
  logic                                                   be_found;
  logic                                                   no_eye;
  logic                                                   be_turn;
  logic     [NUM_QUEUES-1:0]                              grant;
  logic     [   NUM_CTX-1:0]                              pop_ctx;
  qentry_t                                                head;
  logic                                                   head_release;
  logic                                                   room;
  logic                                                   pop;
  logic                                                   pop_eye;
  logic                                                   pop_be;

  logic                                                   o1_valid_r;
  qentry_t                                                o1_r;
  logic                                                   o1_release_r;
  logic                                                   o1_stage_r;
  logic                                                   o1_region_r;
  logic                                                   o2_valid_r;
  // The data stage needs neither the lines nor the fill flag of the pass.
  /* verilator lint_off UNUSEDSIGNAL */
  qentry_t                                                o2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   o2_release_r;
  logic                                                   o2_stage_r;
  logic                                                   o2_region_r;
  logic     [NUM_TEXELS-1:0][   TEXEL_W-1:0]              lane;
  logic     [  STREAM_W-1:0]                              o2_stream;
  logic     [   STREAMS-1:0][NUM_TEXELS-1:0][TEXEL_W-1:0] asm_r;
  logic     [   STREAMS-1:0]                              asm_release_r;
  logic     [NUM_TEXELS-1:0][   TEXEL_W-1:0]              merged;
  tex_out_t                                               out_data;
  logic                                                   out_push;
  logic                                                   out_fifo_ready;
  logic                                                   out_fifo_valid;
  logic     [ OUT_CNT_W-1:0]                              out_count;

  // best-effort groups staged apart from the output
  logic                                                   to_stage;
  logic                                                   stage_new;
  logic                                                   stage_region;
  logic     [   NUM_CTX-1:0]                              stage_grant;
  logic     [     CTX_W-1:0]                              stage_pick;
  logic     [   REGIONS-1:0]                              stage_busy_r;
  logic     [   REGIONS-1:0][     CTX_W-1:0]              stage_ctx_r;
  logic     [   REGIONS-1:0]                              stage_done_r;
  logic     [   REGIONS-1:0]                              stage_aside_r;
  logic     [   REGIONS-1:0][   STAGE_W-1:0]              stage_wptr_r;
  logic     [   REGIONS-1:0]                              stage_more;
  logic                                                   stage_write;
  logic     [   REGIONS-1:0][NUM_TEXELS-1:0][TEXEL_W-1:0] stage_asm_r;
  logic     [   REGIONS-1:0]                              stage_release_r;
  logic     [   NUM_CTX-1:0]                              in_stage;
  logic                                                   free_found;
  logic                                                   free_region;
  logic                                                   plain_busy;
  logic                                                   aside_claim;
  logic     [     CTX_W-1:0]                              aside_ctx;
  logic                                                   drain_found;
  logic                                                   drain_pick;
  logic                                                   drain_region_r;
  logic     [NUM_TEXELS-1:0][   TEXEL_W-1:0]              asm_base;
  logic                                                   asm_release;
  logic                                                   drain_start;
  logic                                                   drain_r;
  logic     [   STAGE_W-1:0]                              drain_ptr_r;
  logic                                                   drain_re;
  logic                                                   drain_read_r;
  tex_out_t                                               stage_rdata;
  logic                                                   fifo_push;
  tex_out_t                                               fifo_data;
  logic     [ OUT_CNT_W+1:0]                              out_pending;

  // first set bit, as a one-hot vector
  function automatic logic [NUM_CTX-1:0] first_set(input logic [NUM_CTX-1:0] bits);
    logic [NUM_CTX-1:0] below;

    below = '0;
    for (int c = 1; c < NUM_CTX; c++) begin
      below[c] = below[c-1] || bits[c-1];
    end
    return bits & ~below;
  endfunction

  function automatic logic [NUM_CTX-1:0] ctx_onehot(input logic [CTX_W-1:0] index);
    logic [NUM_CTX-1:0] onehot;

    for (int c = 0; c < NUM_CTX; c++) begin
      onehot[c] = (index == CTX_W'(c));
    end
    return onehot;
  endfunction

  function automatic logic [CTX_W-1:0] ctx_index(input logic [NUM_CTX-1:0] onehot);
    logic [CTX_W-1:0] index;

    index = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (onehot[c]) begin
        index = index | c[CTX_W-1:0];
      end
    end
    return index;
  endfunction

  // Look a line up as an AND-OR tree over its set and way, which maps to
  // far fewer cells than a multiplexer tree over the line number.
  function automatic logic line_found(input logic [BANK_LINES-1:0] lines,
                                      input logic [LINE_W-1:0] line);
    logic [BANK_SETS-1:0] set_sel;
    logic [  TC_WAYS-1:0] way_sel;
    logic                 in_set;
    logic                 found;

    for (int set = 0; set < BANK_SETS; set++) begin
      set_sel[set] = (line[LINE_W-1:WAY_W] == SET_W'(set));
    end
    for (int way = 0; way < TC_WAYS; way++) begin
      way_sel[way] = (line[WAY_W-1:0] == WAY_W'(way));
    end
    found = 1'b0;
    for (int set = 0; set < BANK_SETS; set++) begin
      in_set = 1'b0;
      for (int way = 0; way < TC_WAYS; way++) begin
        in_set = in_set || (way_sel[way] && lines[set*TC_WAYS+way]);
      end
      found = found || (set_sel[set] && in_set);
    end
    return found;
  endfunction

  // reduce each line state to its valid flag
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        line_valid[b][l] = (i_line_state[b][l] == LINE_VALID);
      end
    end
  end

  // find the lines of each entry behind a head that are not valid yet
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_next
    for (genvar b = 0; b < TC_BANKS; b++) begin : g_bank
      assign next_wait[q][b] = i_head_next[q].bank_used[b] && !line_found(
          line_valid[b], i_head_next[q].bank_line[b]
      );
    end
  end

  // A line completed in one cycle shows as valid in the next, so the
  // completion is held a cycle to clear the head flags that were taken
  // from the line state of the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    done_bank_r <= i_done_bank;
    done_line_r <= i_done_line;
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        head_filled[q][b] = done_valid_r && (done_bank_r == BANK_W'(b))
            && (done_line_r == i_head[q].bank_line[b]);
      end
    end
  end

  // Keep a flag per bank for the lines of each head that the next cycle
  // will show, so the choice of queue starts at flops. A head takes the
  // flags of the entry behind it, and a held head clears its flags on line
  // completions only. That is exact because the lines of a queued pass are
  // pinned, so a valid one stays valid and only a completion makes one valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '1;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_head_valid[q] && !o_pop[q]) begin
          head_wait_r[q] <= head_wait_r[q] & ~head_filled[q];
        end else begin
          head_wait_r[q] <= next_wait[q];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      lines_ok[q] = (head_wait_r[q] == '0);
    end
  end

  // Release a head as fill or wait for its lines. A best-effort queue
  // holds only passes of its own context.
  always_comb begin
    // drop a display wait on a held context below the lead floor
    for (int e = 0; e < NUM_EYES; e++) begin
      release_fill[e] = i_head[e].fill || i_ctx_halted[i_head[e].slot.ctx]
          || (!lines_ok[e] && i_lead_low[e] && i_ctx_held[i_head[e].slot.ctx]);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      release_fill[NUM_EYES+c] = i_head[NUM_EYES+c].fill || i_ctx_halted[c];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ready[q] = i_head_valid[q] && (release_fill[q] || lines_ok[q]);
    end
  end

  // find the staging regions in use, and one to claim
  always_comb begin
    in_stage = '0;
    plain_busy = 1'b0;
    free_found = 1'b0;
    free_region = 1'b0;
    drain_found = 1'b0;
    drain_pick = 1'b0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (stage_busy_r[r]) begin
        in_stage[stage_ctx_r[r]] = 1'b1;
        plain_busy = plain_busy || !stage_aside_r[r];
      end else begin
        free_found  = 1'b1;
        free_region = r[0];
      end
      if (stage_done_r[r]) begin
        drain_found = 1'b1;
        drain_pick  = r[0];
      end
    end

    aside_claim = 1'b0;
    aside_ctx   = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (i_aside_want[c] && !in_stage[c] && free_found) begin
        aside_claim = 1'b1;
        aside_ctx   = c[CTX_W-1:0];
      end
    end
  end

  always_comb begin
    o_aside = '0;
    for (int r = 0; r < REGIONS; r++) begin
      if (stage_busy_r[r] && stage_aside_r[r]) begin
        o_aside[stage_ctx_r[r]] = 1'b1;
      end
    end
  end

  // Continue a staged group, or stage a group whose context found every way
  // of a set pinned, most likely by the group itself. Its passes leave the
  // queue as their lines become valid and free their pins, and the group
  // goes out once whole. Such groups are staged one at a time, so a region
  // is always left for a group set aside, which is served first.
  always_comb begin
    logic [NUM_CTX-1:0] fresh;

    for (int r = 0; r < REGIONS; r++) begin
      stage_more[r] = stage_busy_r[r] && !stage_done_r[r]
          && ready[QUEUE_BE+QUEUE_W'(stage_ctx_r[r])];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      fresh[c] = i_way_blocked[c] && !i_be_ready[c] && ready[NUM_EYES+c] && !in_stage[c];
    end
    if (!free_found || aside_claim || plain_busy) begin
      fresh = '0;
    end

    stage_new = 1'b0;
    if (stage_more[0]) begin
      stage_region = 1'b0;
      stage_pick   = stage_ctx_r[0];
      stage_grant  = ctx_onehot(stage_ctx_r[0]);
    end else if (stage_more[1]) begin
      stage_region = 1'b1;
      stage_pick   = stage_ctx_r[1];
      stage_grant  = ctx_onehot(stage_ctx_r[1]);
    end else begin
      stage_new = (fresh != '0);
      stage_region = stage_new ? free_region : 1'b0;
      stage_grant = first_set(fresh);
      stage_pick = stage_new ? ctx_index(stage_grant) : stage_ctx_r[0];
    end
  end

  // Rotate over the best-effort queues. A best-effort group starts only once
  // all its passes are queued and their lines are valid, because a later
  // pass could still park for retry and hold the best-effort stream on its
  // context's bucket.
  always_comb begin
    logic [NUM_CTX-1:0] ahead;

    for (int c = 0; c < NUM_CTX; c++) begin
      be_cand[c] = ready[NUM_EYES+c] && i_be_ready[c] && !in_stage[c];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ahead[c] = be_cand[c] && (CTX_W'(c) >= be_ptr_r);
    end
    be_grant = first_set((ahead != '0) ? ahead : be_cand);
    be_found = (be_cand != '0);
  end

  // Choose a queue for each pass, the eyes first, as a one-hot grant, so
  // the pops do not wait for an encoded choice. Each eye and the
  // best-effort stream keep their own slot assembly here and their own
  // group in the filter, so the eyes interleave at any pass and neither
  // waits on a line that only the other needs. Best-effort groups go out
  // one at a time.
  always_comb begin
    no_eye = !ready[0] && !ready[1];
    be_turn = !drain_r && no_eye && !locked_r && !drain_found;
    to_stage = be_turn && !be_found;
    drain_start = !drain_r && no_eye && !locked_r && drain_found && !(o1_valid_r && o1_stage_r);

    grant = '0;
    grant[0] = !drain_r && ready[0] && (!ready[1] || last_eye_r);
    grant[1] = !drain_r && ready[1] && (!ready[0] || !last_eye_r);
    for (int c = 0; c < NUM_CTX; c++) begin
      grant[NUM_EYES+c] = (!drain_r && no_eye && locked_r && (lock_queue_r == QUEUE_W'(NUM_EYES + c))
           && ready[NUM_EYES+c])
          || (be_turn && be_found && be_grant[c]) || (to_stage && stage_grant[c]);
    end
  end

  // credit the output for a slot's last pass
  assign out_pending = (OUT_CNT_W + 2)'(out_count)
      + (OUT_CNT_W + 2)'(o1_valid_r && o1_r.last && !o1_stage_r)
      + (OUT_CNT_W + 2)'(o2_valid_r && o2_r.last && !o2_stage_r) + (OUT_CNT_W + 2)'(drain_read_r);
  assign room = int'(out_pending) < OUT_DEPTH;

  // Pop each queue on the last flag of its own head, so the pop does not
  // wait for the head multiplexer.
  always_comb begin
    o_pop_be_end = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_pop[q] = grant[q] && (to_stage || !i_head[q].last || room);
      if (q >= NUM_EYES) begin
        o_pop_be_end = o_pop_be_end || (o_pop[q] && i_head[q].last && i_head[q].slot.last);
      end
    end
    pop_ctx = o_pop[NUM_QUEUES-1:NUM_EYES];
  end

  assign pop = (o_pop != '0);
  assign pop_eye = (o_pop[NUM_EYES-1:0] != '0);
  assign pop_be = (pop_ctx != '0);
  assign o_pop_be_ctx = ctx_index(pop_ctx);

  // take the popped head
  always_comb begin
    head = '0;
    head_release = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (o_pop[q]) begin
        head = head | i_head[q];
        head_release = head_release || release_fill[q];
      end
    end
  end

  // read the banks and free the pins a cycle after the pop
  always_comb begin
    for (int b = 0; b < TC_BANKS; b++) begin
      o_unpin[b] = o1_valid_r && o1_r.bank_used[b];
      o_unpin_line[b] = o1_r.bank_line[b];
      o_re[b] = o1_valid_r && o1_r.bank_used[b] && !o1_release_r;
      o_raddr[b] = o1_r.bank_line[b];
    end
  end

  // hold the best-effort stream for its group and count complete groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      lock_queue_r <= QUEUE_BE;
      last_eye_r <= 1'b0;
      be_ptr_r <= '0;
    end else begin
      if (pop_eye) begin
        last_eye_r <= o_pop[1];
      end
      if (pop_be && !to_stage) begin
        locked_r <= !o_pop_be_end;
        lock_queue_r <= QUEUE_BE + QUEUE_W'(o_pop_be_ctx);
        if (!locked_r) begin
          be_ptr_r <= o_pop_be_ctx + 1'b1;
        end
      end
    end
  end

  // carry the pass to the bank read, then to the data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_valid_r <= 1'b0;
      o2_valid_r <= 1'b0;
    end else begin
      o1_valid_r <= pop;
      o2_valid_r <= o1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      o1_r <= head;
      o1_release_r <= head_release;
      o1_stage_r <= to_stage;
      o1_region_r <= stage_region;
    end
    if (o1_valid_r) begin
      o2_r <= o1_r;
      o2_release_r <= o1_release_r;
      o2_stage_r <= o1_stage_r;
      o2_region_r <= o1_region_r;
    end
  end

  // select texels and assemble the slot
  assign o2_stream = o2_r.slot.be ? STREAM_W'(NUM_EYES) : STREAM_W'(o2_r.slot.eye);
  assign asm_base = o2_stage_r ? stage_asm_r[o2_region_r] : asm_r[o2_stream];
  assign asm_release = o2_stage_r ? stage_release_r[o2_region_r] : asm_release_r[o2_stream];

  // select each texel from its bank row
  for (genvar t = 0; t < NUM_TEXELS; t++) begin : g_texel
    slr_tcache_texel u_texel (
        .i_rdata(i_rdata),
        .i_bank (o2_r.tap_bank[t]),
        .i_row  (o2_r.tap_row[t]),
        .i_half (o2_r.tap_half[t]),
        .i_luma (o2_r.luma),
        .o_texel(lane[t])
    );
  end

  always_comb begin
    for (int t = 0; t < NUM_TEXELS; t++) begin
      merged[t] = o2_r.served[t] ? lane[t] : asm_base[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_r <= '0;
      asm_release_r <= '0;
    end else if (o2_valid_r && !o2_stage_r) begin
      if (o2_r.last) begin
        asm_r[o2_stream] <= '0;
        asm_release_r[o2_stream] <= 1'b0;
      end else begin
        asm_r[o2_stream] <= merged;
        asm_release_r[o2_stream] <= asm_release_r[o2_stream] || o2_release_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_asm_r <= '0;
      stage_release_r <= '0;
    end else if (o2_valid_r && o2_stage_r) begin
      if (o2_r.last) begin
        stage_asm_r[o2_region_r] <= '0;
        stage_release_r[o2_region_r] <= 1'b0;
      end else begin
        stage_asm_r[o2_region_r] <= merged;
        stage_release_r[o2_region_r] <= stage_release_r[o2_region_r] || o2_release_r;
      end
    end
  end

  always_comb begin
    out_push = o2_valid_r && o2_r.last && !o2_stage_r;
    out_data.slot = o2_r.slot;
    out_data.slot.released = o2_r.slot.released || ((o2_release_r || asm_release) && !o2_r.slot.fill && !o2_r.slot.bg);
    out_data.info = o2_r.info;
    out_data.texel = merged;
    if (out_data.slot.fill || out_data.slot.released) begin
      out_data.texel = '0;
    end
  end

  // keep staged slots until their group is whole
  assign stage_write = o2_valid_r && o2_stage_r && o2_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_busy_r   <= '0;
      stage_ctx_r    <= '0;
      stage_done_r   <= '0;
      stage_aside_r  <= '0;
      stage_wptr_r   <= '0;
      drain_r        <= 1'b0;
      drain_region_r <= 1'b0;
      drain_ptr_r    <= '0;
      drain_read_r   <= 1'b0;
    end else begin
      drain_read_r <= drain_re;

      // mark a staged group that is set aside
      for (int r = 0; r < REGIONS; r++) begin
        if (stage_busy_r[r] && !stage_done_r[r] && i_aside_want[stage_ctx_r[r]]) begin
          stage_aside_r[r] <= 1'b1;
        end
      end

      // claim a free region for a group set aside
      if (aside_claim) begin
        stage_busy_r[free_region]  <= 1'b1;
        stage_ctx_r[free_region]   <= aside_ctx;
        stage_aside_r[free_region] <= 1'b1;
      end

      if (pop && to_stage) begin
        stage_busy_r[stage_region] <= 1'b1;
        stage_ctx_r[stage_region]  <= stage_pick;
        if (o_pop_be_end) begin
          stage_done_r[stage_region] <= 1'b1;
        end
      end
      if (stage_write) begin
        stage_wptr_r[o2_region_r] <= stage_wptr_r[o2_region_r] + 1'b1;
      end
      if (drain_start) begin
        drain_r        <= 1'b1;
        drain_region_r <= drain_pick;
        drain_ptr_r    <= '0;
      end

      // free the region, or keep it for the next group set aside
      if (drain_re) begin
        drain_ptr_r <= drain_ptr_r + 1'b1;
        if ((drain_ptr_r + 1'b1) == stage_wptr_r[drain_region_r]) begin
          drain_r <= 1'b0;
          stage_done_r[drain_region_r] <= 1'b0;
          stage_wptr_r[drain_region_r] <= '0;
          if (!(stage_aside_r[drain_region_r] && i_aside_want[stage_ctx_r[drain_region_r]])) begin
            stage_busy_r[drain_region_r]  <= 1'b0;
            stage_aside_r[drain_region_r] <= 1'b0;
          end
        end
      end
    end
  end

  assign drain_re = drain_r && (int'(out_pending) < OUT_DEPTH);

  slr_ram_1r1w #(
      .DEPTH(REGIONS * STAGE_DEPTH),
      .WIDTH($bits(tex_out_t))
  ) u_stage (
      .i_clk  (i_clk),
      .i_we   (stage_write),
      .i_waddr({o2_region_r, stage_wptr_r[o2_region_r]}),
      .i_wdata(out_data),
      .i_re   (drain_re),
      .i_raddr({drain_region_r, drain_ptr_r}),
      .o_rdata(stage_rdata)
  );

  assign fifo_push   = out_push || drain_read_r;
  assign fifo_data   = drain_read_r ? stage_rdata : out_data;

  // offer nothing in a cycle that samples reset
  assign o_out_valid = out_fifo_valid && i_rst_n;

  slr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(tex_out_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(out_fifo_ready),
      .i_data (fifo_data),
      .o_valid(out_fifo_valid),
      .i_ready(i_out_ready && i_rst_n),
      .o_data (o_out),
      .o_count(out_count)
  );

`ifndef SYNTHESIS
  // check every line of each head in the line state
  logic [NUM_QUEUES-1:0] head_lost;
  logic [NUM_QUEUES-1:0] head_lines_ok;
  logic [NUM_QUEUES-1:0] next_lines_ok;
  logic [NUM_QUEUES-1:0] lines_ok_ref_r;
  logic [NUM_QUEUES-1:0] head_ctx_wrong;
  logic [NUM_TEXELS-1:0] half_odd;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_lost[q] = 1'b0;
      head_lines_ok[q] = 1'b1;
      next_lines_ok[q] = (next_wait[q] == '0);
      for (int b = 0; b < TC_BANKS; b++) begin
        if (i_head[q].bank_used[b] && (i_line_state[b][i_head[q].bank_line[b]] != LINE_VALID)) begin
          head_lines_ok[q] = 1'b0;
        end
        if (i_head_valid[q] && i_head[q].bank_used[b] && !release_fill[q]
            && (i_line_state[b][i_head[q].bank_line[b]] == LINE_INVALID)) begin
          head_lost[q] = 1'b1;
        end
      end
      head_ctx_wrong[q] = (q >= NUM_EYES) && i_head_valid[q]
          && (i_head[q].slot.ctx != CTX_W'(q - NUM_EYES));
    end
    for (int t = 0; t < NUM_TEXELS; t++) begin
      half_odd[t] = o2_r.tap_half[t][0];
    end
  end

  // take the line check of the head that the next cycle will show straight
  // from the line state, to check the flags kept from completions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_ok_ref_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        lines_ok_ref_r[q] <= (i_head_valid[q] && !o_pop[q]) ? head_lines_ok[q] : next_lines_ok[q];
      end
    end
  end

  // a pinned line loses its data only with a halt of its context
  a_head_lines_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_lost == '0);
  a_lines_ok_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_head_valid & lines_ok & ~release_fill & ~head_lines_ok) == '0);
  a_lines_ok_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_head_valid & (lines_ok ^ lines_ok_ref_r)) == '0);
  a_be_queue_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ctx_wrong == '0);
  a_word_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o2_valid_r && !o2_r.luma) |-> ((half_odd & o2_r.served) == '0));
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> out_fifo_ready);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_push && drain_read_r));
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_write |-> ((stage_wptr_r[o2_region_r] != STAGE_W'(STAGE_DEPTH - 1)) || o2_r.slot.last));
  a_stage_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop && to_stage) |-> (stage_busy_r[stage_region] == !stage_new) && !stage_done_r[stage_region]);
  a_stage_one_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stage_busy_r == '1) |-> (stage_ctx_r[0] != stage_ctx_r[1]));
  a_one_aside_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stage_aside_r[0] && stage_aside_r[1]));
  a_lock_same_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop_be && locked_r) |-> o_pop[lock_queue_r]);
  a_group_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop_be && !locked_r && !(to_stage && !stage_new) && !head.slot.bg) |-> head.slot.first);
`endif

endmodule
