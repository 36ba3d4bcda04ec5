// Texel cache data read and output order

module slr_tcache_out
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_CTX-1:0] i_ctx_halted,
    input logic [NUM_EYES-1:0] i_lead_low,
    input logic [NUM_CTX-1:0] i_ctx_held,
    input logic [NUM_CTX-1:0] i_be_ready,
    input logic [NUM_CTX-1:0] i_way_blocked,
    input  logic [NUM_CTX-1:0] i_aside_want,
    output logic [NUM_CTX-1:0] o_aside,

    // queue heads
    input  logic    [NUM_QUEUES-1:0] i_head_valid,
    input  qentry_t [NUM_QUEUES-1:0] i_head,
    input  qentry_t [NUM_QUEUES-1:0] i_head_next,
    output logic    [NUM_QUEUES-1:0] o_pop,
    output logic                     o_pop_be_end,
    output logic    [     CTX_W-1:0] o_pop_be_ctx,

    // line state and pins
    input  line_state_e [TC_BANKS-1:0][BANK_LINES-1:0] i_line_state,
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

  logic     [NUM_QUEUES-1:0]                 head_lines_ok;
  logic     [NUM_QUEUES-1:0]                 next_lines_ok;
  logic     [NUM_QUEUES-1:0]                 lines_ok_r;
  logic     [NUM_QUEUES-1:0]                 ready;
  logic     [NUM_QUEUES-1:0]                 release_fill;
  logic                                      locked_r;
  logic     [   QUEUE_W-1:0]                 lock_queue_r;
  logic                                      last_eye_r;
  logic     [     CTX_W-1:0]                 be_ptr_r;
  logic                                      sel_valid;
  logic     [   QUEUE_W-1:0]                 sel;
  qentry_t                                   head;
  logic                                      room;
  logic                                      credit;
  logic                                      pop;

  logic                                      o1_valid_r;
  qentry_t                                   o1_r;
  logic                                      o1_release_r;
  logic                                      o1_stage_r;
  logic                                      o1_region_r;
  logic                                      o2_valid_r;
  qentry_t                                   o2_r;
  logic                                      o2_release_r;
  logic                                      o2_stage_r;
  logic                                      o2_region_r;
  logic     [   STREAM_W-1:0]                 o2_stream;
  logic     [STREAMS-1:0][NUM_TEXELS-1:0][TEXEL_W-1:0] asm_r;
  logic     [   STREAMS-1:0]                 asm_release_r;
  logic     [NUM_TEXELS-1:0][   TEXEL_W-1:0] merged;
  tex_out_t                                  out_data;
  logic                                      out_push;
  logic                                      out_fifo_ready;
  logic                                      out_fifo_valid;
  logic     [ OUT_CNT_W-1:0]                 out_count;

  // best-effort groups staged apart from the output
  logic                                      to_stage;
  logic                                      stage_found;
  logic                                      stage_new;
  logic                                      stage_region;
  logic     [     CTX_W-1:0]                 stage_pick;
  logic     [   REGIONS-1:0]                 stage_busy_r;
  logic     [   REGIONS-1:0][CTX_W-1:0]      stage_ctx_r;
  logic     [   REGIONS-1:0]                 stage_done_r;
  logic     [   REGIONS-1:0]                 stage_aside_r;
  logic     [   REGIONS-1:0][STAGE_W-1:0]    stage_wptr_r;
  logic                                      stage_write;
  logic     [   REGIONS-1:0][NUM_TEXELS-1:0][TEXEL_W-1:0] stage_asm_r;
  logic     [   REGIONS-1:0]                 stage_release_r;
  logic     [   NUM_CTX-1:0]                 in_stage;
  logic                                      free_found;
  logic                                      free_region;
  logic                                      plain_busy;
  logic                                      aside_claim;
  logic     [     CTX_W-1:0]                 aside_ctx;
  logic                                      drain_found;
  logic                                      drain_pick;
  logic                                      drain_region_r;
  logic     [NUM_TEXELS-1:0][   TEXEL_W-1:0] asm_base;
  logic                                      asm_release;
  logic                                      drain_start;
  logic                                      drain_r;
  logic     [   STAGE_W-1:0]                 drain_ptr_r;
  logic                                      drain_re;
  logic                                      drain_read_r;
  tex_out_t                                  stage_rdata;
  logic                                      fifo_push;
  tex_out_t                                  fifo_data;
  logic     [ OUT_CNT_W+1:0]                 out_pending;

  // check the lines of each head and of the entry behind it
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_lines_ok[q] = 1'b1;
      next_lines_ok[q] = 1'b1;
      for (int b = 0; b < TC_BANKS; b++) begin
        if (i_head[q].bank_used[b] && (i_line_state[b][i_head[q].bank_line[b]] != LINE_VALID)) begin
          head_lines_ok[q] = 1'b0;
        end
        if (i_head_next[q].bank_used[b]
            && (i_line_state[b][i_head_next[q].bank_line[b]] != LINE_VALID)) begin
          next_lines_ok[q] = 1'b0;
        end
      end
    end
  end

  // Register the line check of the head that the next cycle will show, so
  // the choice of queue starts at flops. The lines of a queued pass are
  // pinned and stay valid once valid, so the flag cannot go stale, and a
  // line filled in this cycle is seen one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_ok_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        lines_ok_r[q] <= (i_head_valid[q] && !o_pop[q]) ? head_lines_ok[q] : next_lines_ok[q];
      end
    end
  end

  // release a head as fill or wait for its lines
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      release_fill[q] = i_head[q].fill || i_ctx_halted[i_head[q].slot.ctx];

      // drop a display wait on a held context below the lead floor
      if (q < NUM_EYES) begin
        release_fill[q] = release_fill[q]
            || (!lines_ok_r[q] && i_lead_low[q] && i_ctx_held[i_head[q].slot.ctx]);
      end
      ready[q] = i_head_valid[q] && (release_fill[q] || lines_ok_r[q]);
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
        free_found = 1'b1;
        free_region = r[0];
      end
      if (stage_done_r[r]) begin
        drain_found = 1'b1;
        drain_pick = r[0];
      end
    end

    aside_claim = 1'b0;
    aside_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (i_aside_want[c] && !in_stage[c] && free_found) begin
        aside_claim = 1'b1;
        aside_ctx = c[CTX_W-1:0];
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

  // Choose a queue for each pass, the eyes first. Each eye and the
  // best-effort stream keep their own slot assembly here and their own group
  // in the filter, so the eyes interleave at any pass and neither waits on
  // a line that only the other needs. Best-effort groups go out one at a
  // time.
  always_comb begin
    logic [   NUM_CTX-1:0] be_cand;
    logic [     CTX_W-1:0] be_pick;
    logic [     CTX_W-1:0] be_next;
    logic                  be_found;

    // A best-effort group starts only once all its passes are queued and
    // their lines are valid, because a later pass could still park for
    // retry and hold the best-effort stream on its context's bucket.
    for (int c = 0; c < NUM_CTX; c++) begin
      be_cand[c] = ready[NUM_EYES+c] && i_be_ready[c] && !in_stage[c];
    end

    // Continue a staged group, or stage a group whose context found every
    // way of a set pinned, most likely by the group itself. Its passes leave
    // the queue as their lines become valid and free their pins, and the
    // group goes out once whole. Such groups are staged one at a time, so a
    // region is always left for a group set aside, which is served first.
    stage_found = 1'b0;
    stage_new = 1'b0;
    stage_region = 1'b0;
    stage_pick = stage_ctx_r[0];
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (stage_busy_r[r] && !stage_done_r[r] && ready[QUEUE_BE+QUEUE_W'(stage_ctx_r[r])]) begin
        stage_found = 1'b1;
        stage_region = r[0];
        stage_pick = stage_ctx_r[r];
      end
    end
    if (!stage_found && free_found && !aside_claim && !plain_busy) begin
      for (int c = NUM_CTX - 1; c >= 0; c--) begin
        if (i_way_blocked[c] && !i_be_ready[c] && ready[NUM_EYES+c] && !in_stage[c]) begin
          stage_found = 1'b1;
          stage_new = 1'b1;
          stage_region = free_region;
          stage_pick = c[CTX_W-1:0];
        end
      end
    end

    // rotate over the best-effort queues
    be_found = 1'b0;
    be_pick  = be_ptr_r;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      be_next = be_ptr_r + CTX_W'(k);
      if (be_cand[be_next]) begin
        be_found = 1'b1;
        be_pick  = be_next;
      end
    end

    sel_valid = 1'b1;
    to_stage = 1'b0;
    drain_start = 1'b0;
    if (drain_r) begin
      sel = lock_queue_r;
      sel_valid = 1'b0;
    end else if (ready[0] && ready[1]) begin
      sel = last_eye_r ? QUEUE_W'(0) : QUEUE_W'(1);
    end else if (ready[0]) begin
      sel = QUEUE_W'(0);
    end else if (ready[1]) begin
      sel = QUEUE_W'(1);
    end else if (locked_r) begin
      sel = lock_queue_r;
      sel_valid = ready[lock_queue_r];
    end else if (drain_found) begin
      sel = QUEUE_BE + QUEUE_W'(stage_ctx_r[drain_pick]);
      sel_valid = 1'b0;
      drain_start = !(o1_valid_r && o1_stage_r);
    end else if (be_found) begin
      sel = QUEUE_BE + QUEUE_W'(be_pick);
    end else begin
      sel = QUEUE_BE + QUEUE_W'(stage_pick);
      sel_valid = stage_found;
      to_stage = 1'b1;
    end
  end

  assign head = i_head[sel];
  assign out_pending = (OUT_CNT_W + 2)'(out_count)
      + (OUT_CNT_W + 2)'(o1_valid_r && o1_r.last && !o1_stage_r)
      + (OUT_CNT_W + 2)'(o2_valid_r && o2_r.last && !o2_stage_r) + (OUT_CNT_W + 2)'(drain_read_r);
  assign room = int'(out_pending) < OUT_DEPTH;
  assign credit = to_stage || !head.last || room;
  assign pop = sel_valid && credit;
  assign o_pop_be_ctx = CTX_W'(sel - QUEUE_BE);

  // Pop each queue on the last flag of its own head, so the pop does not
  // wait for the head multiplexer.
  always_comb begin
    o_pop_be_end = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_pop[q] = sel_valid && (sel == QUEUE_W'(q)) && (to_stage || !i_head[q].last || room);
      if (q >= NUM_EYES) begin
        o_pop_be_end = o_pop_be_end || (o_pop[q] && i_head[q].last && i_head[q].slot.last);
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
      if (pop && (sel < QUEUE_BE)) begin
        last_eye_r <= sel[0];
      end
      if (pop && !to_stage && (sel >= QUEUE_BE)) begin
        locked_r <= !(head.last && head.slot.last);
        lock_queue_r <= sel;
        if (!locked_r) begin
          be_ptr_r <= CTX_W'(sel - QUEUE_BE) + 1'b1;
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
      o1_release_r <= release_fill[sel];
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

  always_comb begin
    logic [ROW_W+TEXEL_W-1:0] word;
    logic [      TEXEL_W-1:0] lane;

    for (int t = 0; t < NUM_TEXELS; t++) begin
      word = {{TEXEL_W{1'b0}}, i_rdata[o2_r.tap_bank[t]][o2_r.tap_row[t]]};
      lane = word[16*int'(o2_r.tap_half[t])+:TEXEL_W];
      if (o2_r.luma) begin
        lane[TEXEL_W-1:16] = '0;
      end
      merged[t] = o2_r.served[t] ? lane : asm_base[t];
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
        if (head.last && head.slot.last) begin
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

  assign fifo_push = out_push || drain_read_r;
  assign fifo_data = drain_read_r ? stage_rdata : out_data;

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
  // a pinned line loses its data only with a halt of its context
  logic [NUM_QUEUES-1:0] head_lost;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_lost[q] = 1'b0;
      for (int b = 0; b < TC_BANKS; b++) begin
        if (i_head_valid[q] && i_head[q].bank_used[b] && !release_fill[q]
            && (i_line_state[b][i_head[q].bank_line[b]] == LINE_INVALID)) begin
          head_lost[q] = 1'b1;
        end
      end
    end
  end

  a_head_lines_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_lost == '0);
  a_lines_ok_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_head_valid & lines_ok_r & ~release_fill & ~head_lines_ok) == '0);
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
    (pop && locked_r && (sel >= QUEUE_BE)) |-> (sel == lock_queue_r));
  a_group_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop && !locked_r && (sel >= QUEUE_BE) && !(to_stage && !stage_new) && !head.slot.bg)
      |-> head.slot.first);
`endif

endmodule
