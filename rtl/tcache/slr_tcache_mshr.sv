// Texel cache miss status holding registers

module slr_tcache_mshr
  import slr_pkg::*;
  import slr_tcache_pkg::*;
#(
    parameter int MSHRS  = TC_MSHRS,
    parameter int BANKS  = TC_BANKS,
    parameter int GROUPS = MSHR_GROUPS
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input bind_set_t               i_bind,
    input logic      [NUM_CTX-1:0] i_ctx_halted,

    // allocation from the tag stage
    output logic        [OFFER_W-1:0]           o_offers,
    input  logic        [  BANKS-1:0]           i_alloc,
    input  mshr_alloc_t [  BANKS-1:0]           i_alloc_info,
    output logic        [NUM_CTX-1:0][MSHR_W:0] o_count,
    output logic        [   MSHR_W:0]           o_be_count,

    // reads
    output logic    o_rd_req_valid,
    input  logic    i_rd_req_ready,
    output rd_req_t o_rd_req,
    input  logic    i_rd_rsp_valid,
    output logic    o_rd_rsp_ready,
    // Every fill read is one beat, so the last flag carries nothing new.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // fills and line completion
    output logic                  o_fill_valid,
    output fill_wr_t              o_fill,
    output logic                  o_done_valid,
    output logic     [BANK_W-1:0] o_done_bank,
    output logic     [LINE_W-1:0] o_done_line,

    output logic [NUM_CTX-1:0] o_ctx_busy
);

  localparam int REQ_FIFO_DEPTH = 4;
  localparam int ENTRY_W = $clog2(MSHRS);
  localparam int GROUP_ENTRIES = MSHRS / GROUPS;
  localparam int ENTRY_GROUP_W = $clog2(GROUPS);
  localparam int ENTRY_MEMBER_W = $clog2(GROUP_ENTRIES);
  localparam int CNT_W = MSHR_W + 1;
  localparam int FIFO_CNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int INFLIGHT_W = 4;
  localparam int ROWOFF_W = TY_W + 1 + PITCH_W;

  // entries
  logic        [     MSHRS-1:0]                     busy_r;
  logic        [     MSHRS-1:0]                     pend0_r;
  logic        [     MSHRS-1:0]                     pend1_r;
  logic        [     MSHRS-1:0][               1:0] recv_r;
  mshr_alloc_t [     MSHRS-1:0]                     info_r;

  logic        [   NUM_CTX-1:0][         CNT_W-1:0] count_r;
  logic        [   NUM_CTX-1:0][         CNT_W-1:0] be_count_r;

  // issue pipeline
  logic        [     MSHRS-1:0]                     issue_req;
  logic        [     MSHRS-1:0]                     issue_ahead;
  logic        [     MSHRS-1:0]                     pick_hot;
  mshr_alloc_t                                      pick_info;
  logic                                             pick_valid;
  logic        [   ENTRY_W-1:0]                     pick;
  logic                                             pick_row;
  logic                                             pick_again;
  logic        [   ENTRY_W-1:0]                     ptr_r;
  logic                                             p1_valid_r;
  logic        [   ENTRY_W-1:0]                     p1_mshr_r;
  logic                                             p1_row_r;
  // The line and row fields of an entry are not needed for the address.
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_alloc_t                                      p1_info_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             p2_valid_r;
  rd_req_t                                          p2_req_r;
  logic        [    ADDR_W-1:0]                     p2_base_r;
  logic        [  ROWOFF_W-1:0]                     p2_rowoff_r;
  logic                                             fifo_ready;
  logic                                             req_fifo_valid;
  logic        [FIFO_CNT_W-1:0]                     fifo_count;
  rd_req_t                                          p2_req;
  logic        [   NUM_CTX-1:0][    INFLIGHT_W-1:0] inflight_r;

  // responses
  logic                                             rsp_take;
  logic        [   ENTRY_W-1:0]                     rsp_mshr;
  logic                                             rsp_row;
  logic                                             rsp_drop;
  logic                                             rsp_last;

  // allocation
  logic        [    GROUPS-1:0]                     offer_valid;
  logic        [    GROUPS-1:0][ENTRY_MEMBER_W-1:0] offer_member;
  logic        [    GROUPS-1:0][       OFFER_W-1:0] offer_pos;
  logic        [     BANKS-1:0][          BANK_W:0] alloc_rank;
  logic        [      BANK_W:0]                     alloc_total;
  logic        [    GROUPS-1:0]                     taken;
  logic        [    GROUPS-1:0][       ENTRY_W-1:0] taken_mshr;
  mshr_alloc_t [    GROUPS-1:0]                     taken_info;

  // set bit m when any bit below m is set
  function automatic logic [MSHRS-1:0] lower_any(input logic [MSHRS-1:0] bits);
    logic [MSHRS-1:0] seen;
    seen = bits;
    for (int d = 1; d < MSHRS; d = 2 * d) begin
      seen = seen | (seen << d);
    end
    return seen << 1;
  endfunction

  // offer the lowest free entry of each group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      offer_valid[g]  = 1'b0;
      offer_member[g] = '0;
      for (int k = GROUP_ENTRIES - 1; k >= 0; k--) begin
        if (!busy_r[g*GROUP_ENTRIES+k]) begin
          offer_valid[g]  = 1'b1;
          offer_member[g] = k[ENTRY_MEMBER_W-1:0];
        end
      end
    end
  end

  // rank the offers and the allocations
  always_comb begin
    o_offers = '0;
    for (int g = 0; g < GROUPS; g++) begin
      offer_pos[g] = o_offers;
      o_offers = o_offers + OFFER_W'(offer_valid[g]);
    end
    alloc_total = '0;
    for (int b = 0; b < BANKS; b++) begin
      alloc_rank[b] = alloc_total;
      alloc_total   = alloc_total + (BANK_W + 1)'(i_alloc[b]);
    end
  end

  // The n-th allocating bank, counted from bank 0, takes the n-th offer.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      taken[g] = offer_valid[g] && ((BANK_W + 1)'(offer_pos[g]) < alloc_total);
      taken_mshr[g] = {ENTRY_GROUP_W'(g), offer_member[g]};
      taken_info[g] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (i_alloc[b] && (alloc_rank[b] == (BANK_W + 1)'(offer_pos[g]))) begin
          taken_info[g] = i_alloc_info[b];
        end
      end
    end
  end

  // sum the best-effort counts
  always_comb begin
    o_count = count_r;
    o_be_count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      o_be_count = o_be_count + be_count_r[c];
    end
  end

  // decode the response
  assign o_rd_rsp_ready = i_rst_n;
  assign rsp_take = i_rd_rsp_valid && i_rst_n;
  assign rsp_mshr = i_rd_rsp.tag[ENTRY_W:1];
  assign rsp_row = i_rd_rsp.tag[0];

  // A halted context's MSHRs are freed at once and can be taken again, so
  // its late responses are dropped by context, never matched by index.
  assign rsp_drop = i_ctx_halted[i_rd_rsp.ctx];
  assign rsp_last = (recv_r[rsp_mshr] + 1'b1) == (info_r[rsp_mshr].row1 ? 2'd2 : 2'd1);

  assign o_fill_valid = rsp_take && !rsp_drop;
  assign o_fill.bank = info_r[rsp_mshr].bank;
  assign o_fill.line = info_r[rsp_mshr].line;
  assign o_fill.row = rsp_row;
  assign o_fill.data = i_rd_rsp.data;

  assign o_done_valid = o_fill_valid && rsp_last;
  assign o_done_bank = o_fill.bank;
  assign o_done_line = o_fill.line;

  // Pick a read to send, round robin: the lowest request at or above the
  // pointer, else the lowest request. The pick is kept one-hot up to the
  // entry updates, so no index decode follows the priority search.
  always_comb begin
    logic [MSHRS-1:0] ahead_hot;
    logic [MSHRS-1:0] first_hot;

    for (int m = 0; m < MSHRS; m++) begin
      issue_req[m]   = busy_r[m] && (pend0_r[m] || pend1_r[m]) && !i_ctx_halted[info_r[m].ctx];
      issue_ahead[m] = issue_req[m] && (m[ENTRY_W-1:0] >= ptr_r);
    end
    ahead_hot = issue_ahead & ~lower_any(issue_ahead);
    first_hot = issue_req & ~lower_any(issue_req);
    pick_hot = (issue_ahead != '0) ? ahead_hot : first_hot;
    pick_valid = (issue_req != '0)
        && ((int'(fifo_count) + int'(p1_valid_r) + int'(p2_valid_r)) < REQ_FIFO_DEPTH);

    // read the picked entry
    pick = '0;
    pick_info = '0;
    pick_row = 1'b1;
    pick_again = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (pick_hot[m]) begin
        pick = pick | m[ENTRY_W-1:0];
        pick_info = pick_info | info_r[m];
        pick_row = pick_row && !pend0_r[m];
        pick_again = pick_again || (pend0_r[m] && pend1_r[m]);
      end
    end
  end

  // compute the row address, base + (2 ty + row) pitch + 32 tx
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      ptr_r <= '0;
    end else begin
      p1_valid_r <= pick_valid;
      p2_valid_r <= p1_valid_r;
      // Stay on an entry until both its reads are sent. The second read of
      // a fill then follows the first, not the first reads of later fills.
      if (pick_valid) begin
        ptr_r <= pick_again ? pick : pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The binding also holds fields for the filter and the mesh.
    /* verilator lint_off UNUSEDSIGNAL */
    bind_t layer;
    /* verilator lint_on UNUSEDSIGNAL */

    if (pick_valid) begin
      p1_mshr_r <= pick;
      p1_row_r  <= pick_row;
      p1_info_r <= pick_info;
    end

    layer = i_bind[p1_info_r.eye][p1_info_r.bind_bank][p1_info_r.layer];
    p2_base_r <= (p1_info_r.plane ? layer.chroma_base : layer.base) + ADDR_W'({p1_info_r.tx, 5'd0});
    p2_rowoff_r <= ROWOFF_W'({p1_info_r.ty, p1_row_r}) * ROWOFF_W'(layer.pitch);
    p2_req_r.addr <= '0;
    p2_req_r.len <= '0;
    p2_req_r.ctx <= p1_info_r.ctx;
    p2_req_r.rt <= p1_info_r.rt;
    p2_req_r.tag <= {p1_mshr_r, p1_row_r};
  end

  // offer nothing in a cycle that samples reset
  assign o_rd_req_valid = req_fifo_valid && i_rst_n;

  always_comb begin
    p2_req = p2_req_r;
    p2_req.addr = p2_base_r + ADDR_W'(p2_rowoff_r);
  end

  slr_fifo #(
      .DEPTH(REQ_FIFO_DEPTH),
      .WIDTH($bits(rd_req_t))
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p2_valid_r),
      .o_ready(fifo_ready),
      .i_data (p2_req),
      .o_valid(req_fifo_valid),
      .i_ready(i_rd_req_ready && i_rst_n),
      .o_data (o_rd_req),
      .o_count(fifo_count)
  );

  // update the entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      pend0_r <= '0;
      pend1_r <= '0;
      recv_r  <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (busy_r[m] && i_ctx_halted[info_r[m].ctx]) begin
          busy_r[m]  <= 1'b0;
          pend0_r[m] <= 1'b0;
          pend1_r[m] <= 1'b0;
        end else if (rsp_take && !rsp_drop && (rsp_mshr == m[ENTRY_W-1:0])) begin
          recv_r[m] <= recv_r[m] + 1'b1;
          if (rsp_last) begin
            busy_r[m] <= 1'b0;
          end
        end
        if (pick_valid && pick_hot[m]) begin
          if (pend0_r[m]) begin
            pend0_r[m] <= 1'b0;
          end else begin
            pend1_r[m] <= 1'b0;
          end
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (taken[g]) begin
          busy_r[taken_mshr[g]]  <= 1'b1;
          pend0_r[taken_mshr[g]] <= 1'b1;
          pend1_r[taken_mshr[g]] <= taken_info[g].row1;
          recv_r[taken_mshr[g]]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (taken[g]) begin
        info_r[taken_mshr[g]] <= taken_info[g];
      end
    end
  end

  // count MSHRs and unsent reads per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      be_count_r <= '0;
      inflight_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [CNT_W-1:0] added;
        logic [CNT_W-1:0] added_be;
        logic             freed;
        logic             freed_be;

        added = '0;
        added_be = '0;
        for (int b = 0; b < BANKS; b++) begin
          if (i_alloc[b] && (i_alloc_info[b].ctx == c[CTX_W-1:0])) begin
            added = added + 1'b1;
            if (!i_alloc_info[b].rt) begin
              added_be = added_be + 1'b1;
            end
          end
        end
        freed = o_done_valid && (info_r[rsp_mshr].ctx == c[CTX_W-1:0]);
        freed_be = freed && !info_r[rsp_mshr].rt;
        if (i_ctx_halted[c]) begin
          count_r[c] <= '0;
          be_count_r[c] <= '0;
        end else begin
          count_r[c] <= count_r[c] + added - CNT_W'(freed);
          be_count_r[c] <= be_count_r[c] + added_be - CNT_W'(freed_be);
        end

        inflight_r[c] <= inflight_r[c]
            + INFLIGHT_W'(pick_valid && (pick_info.ctx == c[CTX_W-1:0]))
            - INFLIGHT_W'(o_rd_req_valid && i_rd_req_ready && (o_rd_req.ctx == c[CTX_W-1:0]));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (count_r[c] != '0) || (inflight_r[c] != '0);
    end
  end

`ifndef SYNTHESIS
  // track the reads in flight of each entry
  logic [MSHRS-1:0] out0_r;
  logic [MSHRS-1:0] out1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out0_r <= '0;
      out1_r <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (busy_r[m] && i_ctx_halted[info_r[m].ctx]) begin
          out0_r[m] <= 1'b0;
          out1_r[m] <= 1'b0;
        end else if (rsp_take && !rsp_drop && (rsp_mshr == m[ENTRY_W-1:0])) begin
          if (rsp_row) begin
            out1_r[m] <= 1'b0;
          end else begin
            out0_r[m] <= 1'b0;
          end
        end
        if (pick_valid && (pick == m[ENTRY_W-1:0])) begin
          if (pick_row) begin
            out1_r[m] <= 1'b1;
          end else begin
            out0_r[m] <= 1'b1;
          end
        end
      end
    end
  end

  // check that a live response answers a read in flight
  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_take && !rsp_drop) |-> (rsp_row ? out1_r[rsp_mshr] : out0_r[rsp_mshr]));
  a_free_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> (!pend0_r[rsp_mshr] && !pend1_r[rsp_mshr]
          && (rsp_row ? !out0_r[rsp_mshr] : !out1_r[rsp_mshr])));
  a_alloc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc != '0) |-> ((out0_r | out1_r) & ~busy_r) == '0);

  logic [CNT_W-1:0] busy_total;
  logic [CNT_W-1:0] count_total;

  always_comb begin
    busy_total  = '0;
    count_total = '0;
    for (int m = 0; m < MSHRS; m++) begin
      busy_total = busy_total + CNT_W'(busy_r[m]);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      count_total = count_total + count_r[c];
    end
  end

  // check each live response against its entry
  a_rsp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp_take && !rsp_drop) |-> busy_r[rsp_mshr]);
  a_rsp_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp_take && !rsp_drop) |-> (info_r[rsp_mshr].ctx == i_rd_rsp.ctx));
  a_rsp_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp_take && !rsp_drop) |-> !(rsp_row ? pend1_r[rsp_mshr] : pend0_r[rsp_mshr]));
  a_rsp_row1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp_take && !rsp_drop && rsp_row) |-> info_r[rsp_mshr].row1);
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_total <= (BANK_W + 1)'(o_offers));
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_total == count_total);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r |-> fifo_ready);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
`endif

endmodule
