// Texel cache line selection per bank

module slr_tcache_pass
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    output logic                        o_ready,
    input  slot_t                       i_slot,
    input  tap_info_t [NUM_SAMPLES-1:0] i_info,
    input  tap_t      [ NUM_TEXELS-1:0] i_tap,
    input  slot_ctx_t                   i_ctx,
    input  next_tap_t [NUM_SAMPLES-1:0] i_next,
    output logic                        o_valid,
    input  logic                        i_ready,
    output qentry_t                     o_pass,
    output bank_req_t [   TC_BANKS-1:0] o_req
);

  // tile coordinates above the bank bits
  typedef struct packed {
    logic [TXH_W-1:0] txh;
    logic [TYH_W-1:0] tyh;
  } tile_high_t;

  logic                                         valid_r;
  slot_t                                        slot_r;
  tap_info_t  [NUM_SAMPLES-1:0]                 info_r;
  slot_ctx_t                                    ctx_r;
  next_tap_t  [NUM_SAMPLES-1:0]                 next_r;
  logic       [ NUM_TEXELS-1:0]                 remain_r;
  logic       [ NUM_TEXELS-1:0]                 remain_nxt;
  logic                                         take;

  logic       [ NUM_TEXELS-1:0][      TX_W-1:0] in_tx;
  logic       [ NUM_TEXELS-1:0][      TY_W-1:0] in_ty;
  logic       [ NUM_TEXELS-1:0]                 tap_need_r;
  tile_high_t [ NUM_TEXELS-1:0]                 tap_high_r;
  logic       [ NUM_TEXELS-1:0][    BANK_W-1:0] tap_bank_r;
  logic       [ NUM_TEXELS-1:0]                 tap_row_r;
  logic       [ NUM_TEXELS-1:0][    HALF_W-1:0] tap_half_r;

  logic       [   TC_BANKS-1:0][NUM_TEXELS-1:0] bank_left;
  logic       [   TC_BANKS-1:0]                 sel_found;
  tile_high_t [   TC_BANKS-1:0]                 sel_high;
  logic       [   TC_BANKS-1:0][      TY_W-1:0] sel_ty;
  logic       [ NUM_TEXELS-1:0]                 served;

  logic       [ NUM_TEXELS-1:0]                 next_in;
  tile_high_t [ NUM_TEXELS-1:0]                 next_high;
  logic       [ NUM_TEXELS-1:0][    BANK_W-1:0] next_bank;
  logic       [ NUM_TEXELS-1:0]                 next_hit;
  logic       [   TC_BANKS-1:0]                 predicted;

  localparam int TREE_LEAVES = 1 << $clog2(NUM_TEXELS);

  // hold the slot over its passes
  assign take = !valid_r || (i_ready && (remain_nxt == '0));
  assign o_ready = take && i_rst_n;
  assign o_valid = valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      remain_r <= '0;
    end else if (take) begin
      valid_r <= i_valid;
      for (int t = 0; t < NUM_TEXELS; t++) begin
        remain_r[t] <= i_tap[t].need;
      end
    end else if (i_ready) begin
      remain_r <= remain_nxt;
    end
  end

  // place every incoming tap in its tile and bank
  always_comb begin
    for (int t = 0; t < NUM_TEXELS; t++) begin
      in_tx[t] = tile_x(i_tap[t].i, i_ctx.luma);
      in_ty[t] = tile_y(i_tap[t].j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_valid) begin
      slot_r <= i_slot;
      info_r <= i_info;
      ctx_r  <= i_ctx;
      next_r <= i_next;
      for (int t = 0; t < NUM_TEXELS; t++) begin
        tap_need_r[t] <= i_tap[t].need;
        tap_high_r[t] <= '{txh: in_tx[t][TX_W-1:2], tyh: in_ty[t][TY_W-1:2]};
        tap_bank_r[t] <= bank_of(in_tx[t][1:0], in_ty[t][1:0]);
        tap_row_r[t]  <= i_tap[t].j[0];
        tap_half_r[t] <= i_ctx.luma ? i_tap[t].i[3:0] : {i_tap[t].i[2:0], 1'b0};
      end
    end
  end

  // Let the first remaining tap of each bank pick its line, in a tree that
  // keeps the left child while it holds a remaining tap. A bank with none
  // ends on an empty leaf, so its line reads zero. The taps that share the
  // line's tile are served, and the bank bits of a tile need no compare.
  always_comb begin
    logic       [TREE_LEAVES-1:0] node_left;
    tile_high_t [TREE_LEAVES-1:0] node_high;

    for (int b = 0; b < TC_BANKS; b++) begin
      node_left = '0;
      node_high = '0;
      for (int t = 0; t < NUM_TEXELS; t++) begin
        bank_left[b][t] = remain_r[t] && (tap_bank_r[t] == b[BANK_W-1:0]);
        node_left[t] = bank_left[b][t];
        node_high[t] = tap_high_r[t];
      end
      for (int width = TREE_LEAVES / 2; width >= 1; width = width / 2) begin
        for (int n = 0; n < width; n++) begin
          node_high[n] = node_left[2*n] ? node_high[2*n] : node_high[2*n+1];
          node_left[n] = node_left[2*n] || node_left[2*n+1];
        end
      end
      sel_found[b] = node_left[0];
      sel_high[b] = node_high[0];
      sel_ty[b] = {sel_high[b].tyh, sel_found[b] ? b[1:0] : 2'b00};
    end
    for (int t = 0; t < NUM_TEXELS; t++) begin
      served[t] = remain_r[t] && (tap_high_r[t] == sel_high[tap_bank_r[t]]);
    end
  end

  assign remain_nxt = remain_r & ~served;

  // Give every tap in use the tile of the same tap of its moved sample.
  // The first tap comes moved from the footprint stage, so only the step to
  // the second tap is added here.
  always_comb begin
    logic signed [NEXT_W-1:0] moved_i;
    logic signed [NEXT_W-1:0] moved_j;
    logic        [  TX_W-1:0] next_tx;
    logic        [  TY_W-1:0] next_ty;

    for (int t = 0; t < NUM_TEXELS; t++) begin
      moved_i = next_r[t/NUM_TAPS].i + NEXT_W'(t % 2);
      moved_j = next_r[t/NUM_TAPS].j + NEXT_W'((t / 2) % 2);
      next_in[t] = tap_need_r[t] && (moved_i[NEXT_W-1:TEXCOORD_W] == '0)
          && (moved_j[NEXT_W-1:TEXCOORD_W] == '0);
      next_tx = tile_x(TEXCOORD_W'(moved_i), ctx_r.luma);
      next_ty = tile_y(TEXCOORD_W'(moved_j));
      next_high[t] = '{txh: next_tx[TX_W-1:2], tyh: next_ty[TY_W-1:2]};
      next_bank[t] = bank_of(next_tx[1:0], next_ty[1:0]);
    end
  end

  // match each moved tap with the line of its bank
  always_comb begin
    for (int t = 0; t < NUM_TEXELS; t++) begin
      next_hit[t] = next_in[t] && sel_found[next_bank[t]]
          && (next_high[t] == sel_high[next_bank[t]]);
    end
    for (int b = 0; b < TC_BANKS; b++) begin
      predicted[b] = 1'b0;
      for (int t = 0; t < NUM_TEXELS; t++) begin
        if (next_hit[t] && (next_bank[t] == b[BANK_W-1:0])) begin
          predicted[b] = 1'b1;
        end
      end
    end
  end

  // build the pass for the tag stage
  always_comb begin
    o_pass = '0;
    o_pass.slot = slot_r;
    o_pass.info = info_r;
    o_pass.luma = ctx_r.luma;
    o_pass.fill = slot_r.fill;
    o_pass.last = (remain_nxt == '0);
    o_pass.served = served;
    o_pass.tap_bank = tap_bank_r;
    o_pass.tap_row = tap_row_r;
    o_pass.tap_half = tap_half_r;
    o_pass.bank_used = sel_found;
    for (int b = 0; b < TC_BANKS; b++) begin
      o_req[b].used = sel_found[b];
      o_req[b].set = set_hash(sel_high[b].txh, sel_high[b].tyh, ctx_r.surface, ctx_r.plane);
      o_req[b].tag.ctx = ctx_r.ctx;
      o_req[b].tag.surface = ctx_r.surface;
      o_req[b].tag.plane = ctx_r.plane;
      o_req[b].tag.txh = sel_high[b].txh;
      o_req[b].tag.tyh = sel_high[b].tyh;
      o_req[b].reuse = predicted[b];
      o_req[b].row1 = (LSIZE_W'({sel_ty[b], 1'b1}) < ctx_r.plane_height);
    end
  end

`ifndef SYNTHESIS
  a_pass_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r && remain_r != '0) |-> (served != '0));
  a_served_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> ((served & ~remain_r) == '0));
`endif

endmodule
