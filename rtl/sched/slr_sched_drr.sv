// Writeback deficit round robin, credits and staging entries

module slr_sched_drr
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // shared configuration and slot structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                                       i_glb,
    input  ctx_cfg_t [   NUM_CTX-1:0]                      i_ctx_cfg,
    input  job_t     [   NUM_CTX-1:0]                      i_job,
    input  slot_t                                          i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           i_retire_valid,
    input  logic     [   NUM_CTX-1:0]                      i_ctx_halted,
    input  logic     [   NUM_CTX-1:0]                      i_ctx_drain,
    input  logic     [   NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] i_stage_free,
    input  logic                                           i_be_pass_valid,
    input  logic     [     CTX_W-1:0]                      i_be_pass_ctx,
    input  logic     [   NUM_CTX-1:0]                      i_be_done,
    input  logic     [   NUM_CTX-1:0]                      i_cap_ready,
    input  logic                                           i_decide,
    input  logic                                           i_rt_pick,
    input  logic                                           i_gen,
    input  logic     [     CTX_W-1:0]                      i_gen_ctx,
    input  logic     [LIVE_CNT_W-1:0]                      i_gen_quads,
    input  logic                                           i_gen_job_end,
    input  logic                                           i_push,
    input  logic     [     CTX_W-1:0]                      i_push_ctx,
    input  logic     [SLOT_CNT_W-1:0]                      i_push_count,
    output logic     [   NUM_CTX-1:0]                      o_runnable,
    output logic     [   NUM_CTX-1:0]                      o_can_issue,
    output logic                                           o_be_pick,
    output logic     [     CTX_W-1:0]                      o_be_ctx
);

  localparam int STAGE_CNT_W = $clog2(WB_STAGE_QUADS + 1);
  localparam logic [CREDIT_W-1:0] GROUP_CREDITS = CREDIT_W'(SLOTS_PER_GROUP);

  logic signed [  DEFICIT_W-1:0]                  deficit_r     [NUM_CTX];
  logic signed [  DEFICIT_W-1:0]                  deficit_after [NUM_CTX];
  logic        [    NUM_CTX-1:0][       QW_W-1:0] grant_r;
  logic        [      CTX_W-1:0]                  grant_index_r;
  logic        [      CTX_W-1:0]                  rr_ptr_r;
  logic        [    NUM_CTX-1:0][      CTX_W-1:0] rr_order;
  logic        [    NUM_CTX-1:0][   CREDIT_W-1:0] be_used_r;
  logic        [    NUM_CTX-1:0][STAGE_CNT_W-1:0] stage_used_r;
  logic        [    NUM_CTX-1:0]                  credit_ok;
  logic        [    NUM_CTX-1:0]                  stage_ok;
  logic        [    NUM_CTX-1:0]                  held;
  logic        [    NUM_CTX-1:0]                  own_progress;
  logic        [    NUM_CTX-1:0]                  passed_r;
  logic        [TURN_WAIT_W-1:0]                  turn_wait_r;
  logic        [    NUM_CTX-1:0]                  ready;
  logic        [    NUM_CTX-1:0]                  ready_r;
  logic        [    NUM_CTX-1:0]                  be_ok;
  logic        [    NUM_CTX-1:0]                  chain_ok;
  logic        [    NUM_CTX-1:0]                  has_deficit;
  logic        [    NUM_CTX-1:0]                  gains_turn;
  logic signed [  DEFICIT_W-1:0]                  kept_charged  [NUM_CTX];
  logic signed [  DEFICIT_W-1:0]                  grant_charged [NUM_CTX];
  logic signed [  DEFICIT_W-1:0]                  grant_plain   [NUM_CTX];
  logic                                           be_turn;
  logic        [    NUM_CTX-1:0]                  be_visit;
  logic                                           visit;

  // check which contexts have a job to walk and room for a whole group
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_runnable[c] = i_glb.engine_en && i_job[c].valid && i_ctx_cfg[c].open
                      && !i_ctx_halted[c] && !i_ctx_drain[c] && !i_be_done[c];
      credit_ok[c] = (int'(be_used_r[c]) <= BE_CREDITS - SLOTS_PER_GROUP);
      stage_ok[c] = (int'(stage_used_r[c]) <= WB_STAGE_QUADS - GROUP_QUADS);
      o_can_issue[c] = credit_ok[c] && stage_ok[c];
      held[c] = !o_can_issue[c];
      own_progress[c] = (i_retire_valid && i_retire.be && (int'(i_retire.ctx) == c))
                        || (i_stage_free[c] != '0);
    end
  end

  // Reserve a whole group of credits at the walker and refund the unused
  // part at the queue. Staging entries are taken per live quad at the walker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      be_used_r <= '0;
      stage_used_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [   CREDIT_W-1:0] used;
        logic [STAGE_CNT_W-1:0] staged;

        used   = be_used_r[c];
        staged = stage_used_r[c];
        if (i_gen && (int'(i_gen_ctx) == c)) begin
          used   = used + GROUP_CREDITS;
          staged = staged + STAGE_CNT_W'(i_gen_quads);
        end
        if (i_push && (int'(i_push_ctx) == c)) begin
          used = used - GROUP_CREDITS + CREDIT_W'(i_push_count);
        end
        if (i_retire_valid && i_retire.be && (int'(i_retire.ctx) == c)) begin
          used = used - 1'b1;
        end
        be_used_r[c] <= used;
        stage_used_r[c] <= staged - i_stage_free[c];
      end
    end
  end

  // contexts in round-robin order after the current one
  always_comb begin
    for (int k = 0; k < NUM_CTX; k++) begin
      rr_order[k] = rr_ptr_r + CTX_W'($unsigned(k + 1));
    end
  end

  // deficit of each context after a visit grants its quantum
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic signed [DEFICIT_W-1:0] grant;
      logic signed [DEFICIT_W-1:0] limit;
      grant = $signed({{(DEFICIT_W - QW_W) {1'b0}}, grant_r[c]});
      limit = $signed({{(DEFICIT_W - QW_W - 1) {1'b0}}, grant_r[c], 1'b0});
      deficit_after[c] = deficit_r[c] + grant;

      // cap what a throttled context can save up to two quanta
      if (deficit_after[c] > limit) begin
        deficit_after[c] = limit;
      end
    end
  end

  // check each context against the flags of this cycle
  always_comb begin
    // A context that finished its job in this cycle is not picked again, and
    // a job that has not started waits for a capture of its eye. A context
    // out of credits or staging entries only keeps its turn until it is
    // passed over.
    for (int c = 0; c < NUM_CTX; c++) begin
      ready[c] = o_runnable[c] && i_cap_ready[c]
                 && !(i_gen && i_gen_job_end && (int'(i_gen_ctx) == c));
      be_ok[c] = ready[c] && (o_can_issue[c] || !passed_r[c]);
    end
  end

  // Run the pick chain on the flags of the previous cycle and qualify only
  // the picked context with this cycle's flags. The input ports arrive too
  // late to pass through the chain at 450 MHz, so a change of flag costs at
  // most one cycle of pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= ready;
    end
  end

  // per-context flags for the chain
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      chain_ok[c]    = ready_r[c] && (o_can_issue[c] || !passed_r[c]);
      has_deficit[c] = deficit_r[c] > 0;
      gains_turn[c]  = deficit_after[c] > 0;
    end
  end

  // pick a tile by deficit round robin
  always_comb begin
    // keep the current context while it has deficit, else visit the others in turn
    be_turn  = 1'b0;
    o_be_ctx = rr_ptr_r;
    be_visit = '0;
    if (chain_ok[rr_ptr_r] && has_deficit[rr_ptr_r]) begin
      be_turn = 1'b1;
    end else begin
      for (int k = 0; k < NUM_CTX; k++) begin
        if (!be_turn && chain_ok[rr_order[k]]) begin
          be_visit[rr_order[k]] = 1'b1;
          if (gains_turn[rr_order[k]]) begin
            be_turn  = 1'b1;
            o_be_ctx = rr_order[k];
          end
        end
      end
    end

    // A context out of credits or staging entries keeps its turn while its
    // own slots retire and its own entries are freed, and the walker idles
    // meanwhile. Passing the turn on at once would hand each returned credit
    // or entry to whichever context owns it, so the shares of contexts held
    // by their own read or write latency would follow that latency instead
    // of the weights.
    o_be_pick = be_turn && ready[o_be_ctx] && o_can_issue[o_be_ctx];
  end

  assign visit = i_decide && !i_rt_pick;

  // Work out every candidate deficit from registers alone. The visit select
  // arrives late from the walker's decision and the pass report late from its
  // port, so both only pick among finished values. The granted sum less one
  // is a carry-save add of all ones, and the cap test compares the deficit
  // with the quantum, which equals comparing the sum with twice the quantum.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [DEFICIT_W-1:0] grant;
      logic [DEFICIT_W-1:0] limit;
      logic [DEFICIT_W-1:0] partial;
      logic [DEFICIT_W-1:0] carry;
      grant = {{(DEFICIT_W - QW_W) {1'b0}}, grant_r[c]};
      limit = {{(DEFICIT_W - QW_W - 1) {1'b0}}, grant_r[c], 1'b0};
      kept_charged[c] = deficit_r[c] - $signed(DEFICIT_W'(1));

      partial = ~($unsigned(deficit_r[c]) ^ grant);
      carry = $unsigned(deficit_r[c]) | grant;
      if (deficit_r[c] > $signed(grant)) begin
        grant_plain[c]   = $signed(limit);
        grant_charged[c] = $signed(limit - 1'b1);
      end else begin
        grant_plain[c]   = deficit_r[c] + $signed(grant);
        grant_charged[c] = $signed(partial + (carry << 1));
      end
    end
  end

  // grant quanta on visits, charge each lookup pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        deficit_r[c] <= '0;
      end
      rr_ptr_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic signed [DEFICIT_W-1:0] deficit;
        logic                        charge;
        charge = i_be_pass_valid && (int'(i_be_pass_ctx) == c);
        if (visit && be_visit[c] && ready[c]) begin
          deficit = charge ? grant_charged[c] : grant_plain[c];
        end else begin
          deficit = charge ? kept_charged[c] : deficit_r[c];
        end

        // keep the deficit between jobs, since the cap bounds it
        if (i_ctx_cfg[c].open && !i_ctx_halted[c]) begin
          deficit_r[c] <= deficit;
        end else begin
          deficit_r[c] <= '0;
        end
      end
      if (visit && be_turn) begin
        rr_ptr_r <= o_be_ctx;
      end
    end
  end

  // Pass over a context that waits TURN_WAIT_CYCLES with neither a retire
  // nor a staging free of its own, until one comes, so that a context whose
  // reads stall or whose write responses are held cannot hold the writeback
  // work of the others for longer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_wait_r <= '0;
      passed_r <= '0;
    end else begin
      if (be_ok[rr_ptr_r] && (deficit_r[rr_ptr_r] > 0) && held[rr_ptr_r]
          && !own_progress[rr_ptr_r]) begin
        if (int'(turn_wait_r) == TURN_WAIT_CYCLES - 1) begin
          passed_r[rr_ptr_r] <= 1'b1;
          turn_wait_r <= '0;
        end else begin
          turn_wait_r <= turn_wait_r + 1'b1;
        end
      end else begin
        turn_wait_r <= '0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (own_progress[c]) begin
          passed_r[c] <= 1'b0;
        end
      end
    end
  end

  // quantum grants, one context per cycle for the multiply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_index_r <= '0;
      grant_r <= '0;
    end else begin
      grant_index_r <= grant_index_r + 1'b1;
      grant_r[grant_index_r] <= QW_W'(i_glb.be_quantum) * QW_W'(i_ctx_cfg[grant_index_r].weight);
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_credit_check
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(be_used_r[c]) <= BE_CREDITS);
    a_credit_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire_valid && i_retire.be && (int'(i_retire.ctx) == c)) |-> (be_used_r[c] != '0));
    a_stage_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(stage_used_r[c]) <= WB_STAGE_QUADS);
    a_stage_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_stage_free[c]) <= int'(stage_used_r[c]));
  end
`endif

endmodule
