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
  logic [     CTX_W-1:0]                               mark_ctx_r;
  logic [   EPOCH_W-1:0]                               mark_epoch_r;
  logic                                                unmark_r;
  logic [     CTX_W-1:0]                               unmark_ctx_r;
  logic [   EPOCH_W-1:0]                               unmark_epoch_r;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend_step;
  logic [   NUM_CTX-1:0][ EPOCHS-1:0][     PEND_W-1:0] pend;

  assign o_epoch = cur_r;

  // skip a head epoch whose groups have all left
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      head[c] = head_r[c];
      if ((groups_r[c][head_r[c]] == '0) && (head_r[c] != cur_r[c])) begin
        head[c] = head_r[c] + 1'b1;
      end
      o_ready[c] = (groups_r[c][head[c]] != '0) && ((pend[c][head[c]] == '0) || i_ctx_halted[c]);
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
      mark_count_r <= '0;
      unmark_r     <= 1'b0;
    end else begin
      mark_count_r <= i_ctx_halted[i_mark_ctx] ? '0 : i_mark_count;
      unmark_r     <= i_unmark && !i_ctx_halted[i_unmark_ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    mark_ctx_r     <= i_mark_ctx;
    mark_epoch_r   <= cur_r[i_mark_ctx];
    unmark_ctx_r   <= i_unmark_ctx;
    unmark_epoch_r <= i_unmark_epoch;
  end

  // add the held step to each count
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        pend_step[c][e] = PEND_W'(((mark_ctx_r == c[CTX_W-1:0])
                                   && (mark_epoch_r == e[EPOCH_W-1:0])) ? mark_count_r : '0)
            - PEND_W'(unmark_r && (unmark_ctx_r == c[CTX_W-1:0])
                      && (unmark_epoch_r == e[EPOCH_W-1:0]));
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
