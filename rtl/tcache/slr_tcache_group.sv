// Texel cache best-effort group readiness

module slr_tcache_group
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_CTX-1:0] i_ctx_halted,

    // group ends entering and leaving the best-effort queues
    input logic             i_push_end,
    input logic [CTX_W-1:0] i_push_ctx,
    input logic             i_pop_end,
    input logic [CTX_W-1:0] i_pop_ctx,

    // pending lines pinned and filled
    input  logic [MARK_CNT_W-1:0]              i_mark_count,
    input  logic [     CTX_W-1:0]              i_mark_ctx,
    input  logic                               i_unmark,
    input  logic [     CTX_W-1:0]              i_unmark_ctx,
    input  logic [   EPOCH_W-1:0]              i_unmark_epoch,
    output logic [   NUM_CTX-1:0][EPOCH_W-1:0] o_epoch,

    output logic [NUM_CTX-1:0] o_ready
);

  localparam int PEND_W = MSHR_W + 2;

  logic [   NUM_CTX-1:0][EPOCH_W-1:0]                  head_r;
  logic [   NUM_CTX-1:0][EPOCH_W-1:0]                  cur_r;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend_r;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][GROUP_CNT_W-1:0] groups_r;
  logic [   NUM_CTX-1:0][EPOCH_W-1:0]                  head;

  // marks and unmarks of the last cycle, not yet in the counts
  logic [MARK_CNT_W-1:0]                               mark_count_r;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0]                  mark_hit_r;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0]                  unmark_hit_r;
  logic [    PEND_W-1:0]                               mark_undo;
  logic [    PEND_W-1:0]                               mark_undo_one;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend_zero;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend_step;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0]                  held;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0]                  whole;

  assign o_epoch = cur_r;

  // Find the epochs that hold a group whose lines are all valid. The count
  // with the held step is zero exactly when the register equals the step
  // negated, so no epoch needs an adder before its compare.
  always_comb begin
    mark_undo = -PEND_W'(mark_count_r);
    mark_undo_one = PEND_W'(1) - PEND_W'(mark_count_r);
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        pend_zero[c][e] = !mark_hit_r[c][e] ? PEND_W'(unmark_hit_r[c][e])
            : (unmark_hit_r[c][e] ? mark_undo_one : mark_undo);
        held[c][e] = groups_r[c][e] != '0;
        whole[c][e] = held[c][e] && (pend_r[c][e] == pend_zero[c][e]);
      end
    end
  end

  // Skip a head epoch whose groups have all left. The readiness of both
  // candidate heads is formed first and then picked, to keep it short.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [EPOCH_W-1:0] after;
      logic               skip;

      after = head_r[c] + 1'b1;
      skip = !held[c][head_r[c]] && (head_r[c] != cur_r[c]);
      head[c] = skip ? after : head_r[c];
      if (i_ctx_halted[c]) begin
        o_ready[c] = skip ? held[c][after] : held[c][head_r[c]];
      end else begin
        o_ready[c] = skip ? whole[c][after] : whole[c][head_r[c]];
      end
    end
  end

  // Close the current epoch at each group end while a free epoch is left.
  // With every epoch in use, later groups share the newest one and start
  // only once all its lines are valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      cur_r    <= '0;
      groups_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic push_here;
        logic pop_here;

        push_here = i_push_end && (i_push_ctx == c[CTX_W-1:0]);
        pop_here  = i_pop_end && (i_pop_ctx == c[CTX_W-1:0]);
        head_r[c] <= head[c];
        for (int e = 0; e < EPOCHS; e++) begin
          groups_r[c][e] <= groups_r[c][e]
              + GROUP_CNT_W'(push_here && (cur_r[c] == e[EPOCH_W-1:0]))
              - GROUP_CNT_W'(pop_here && (head[c] == e[EPOCH_W-1:0]));
        end
        if (push_here && ((cur_r[c] + 1'b1) != head[c])) begin
          cur_r[c] <= cur_r[c] + 1'b1;
        end
      end
    end
  end

  // Take the marks and unmarks into flops first and add them a cycle later.
  // The mark count comes from the way compare of the tag stage, so adding
  // it in the same cycle chained both blocks into one path. The pending
  // figure that the readiness reads includes the held step, so the groups
  // start in exactly the same cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_hit_r   <= '0;
      unmark_hit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int e = 0; e < EPOCHS; e++) begin
          mark_hit_r[c][e] <= !i_ctx_halted[c] && (i_mark_ctx == c[CTX_W-1:0])
              && (cur_r[c] == e[EPOCH_W-1:0]);
          unmark_hit_r[c][e] <= i_unmark && !i_ctx_halted[c] && (i_unmark_ctx == c[CTX_W-1:0])
              && (i_unmark_epoch == e[EPOCH_W-1:0]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mark_count_r <= i_mark_count;
  end

  // add the held step to each count
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        pend_step[c][e] = PEND_W'(mark_hit_r[c][e] ? mark_count_r : '0)
            - PEND_W'(unmark_hit_r[c][e]);
        pend[c][e] = pend_r[c][e] + pend_step[c][e];
      end
    end
  end

  // count pending lines per epoch, none while the context is halted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_halted[c]) begin
          pend_r[c] <= '0;
        end else begin
          pend_r[c] <= pend[c];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_CTX-1:0] freed_busy;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      freed_busy[c] = (head[c] != head_r[c]) && (pend[c][head_r[c]] != '0) && !i_ctx_halted[c];
    end
  end

  a_freed_epoch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_busy == '0);
  a_pop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop_end |-> (groups_r[i_pop_ctx][head[i_pop_ctx]] != '0));
`endif

endmodule
