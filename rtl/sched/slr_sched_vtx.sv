// Writeback tile vertex entries

module slr_sched_vtx
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // shared job and group structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t     [       NUM_CTX-1:0] i_job,
    input  group_t                        i_s0_group,
    input  cover_t                        i_s1_cover,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [       NUM_CTX-1:0] i_ctx_halted,
    input  logic     [       NUM_CTX-1:0] i_ctx_drain,
    input  logic     [      NUM_EYES-1:0] i_owner_change,
    input  logic     [NUM_SLOTS_BIND-1:0][SET_BANKS-1:0] i_bank_clear,
    input  logic     [       NUM_CTX-1:0] i_runnable,
    input  logic                          i_pick,
    input  logic     [         CTX_W-1:0] i_pick_ctx,
    input  logic     [    SET_BANK_W-1:0] i_pick_bank,
    // tile positions, of which the pixel offsets are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  be_pos_t                       i_tile,
    input  logic                          i_next_valid,
    input  be_pos_t                       i_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_s0_valid,
    input  logic                          i_s1_valid,
    input  logic                          i_push,
    input  logic     [    SLOT_CNT_W-1:0] i_push_count,
    output logic                          o_tile_ready,
    output logic                          o_vtx_valid,
    input  logic                          i_vtx_ready,
    output vtx_req_t                      o_vtx,
    input  logic                          i_vtx_done,
    input  logic     [   VTX_ENTRY_W-1:0] i_vtx_done_entry,
    input  logic                          i_vtx_used,
    input  logic     [   VTX_ENTRY_W-1:0] i_vtx_used_entry
);

  // context that holds the writeback turn
  logic                                         target_r;
  logic      [         CTX_W-1:0]               target_ctx_r;
  logic                                         target_eye_r;
  logic      [    SET_BANK_W-1:0]               target_bank_r;
  logic      [               1:0]               target_scale_r;
  logic                                         active;
  vtx_tile_t                                    want_now;
  vtx_tile_t                                    want_next;

  // tile entries
  logic      [ NUM_VTX_TILES-1:0]               live_r;
  vtx_tile_t [ NUM_VTX_TILES-1:0]               tag_r;
  logic      [ NUM_VTX_TILES-1:0]               fetching_r;
  logic      [ NUM_VTX_TILES-1:0]               ready_r;
  logic      [ NUM_VTX_TILES-1:0]               stale_r;
  logic      [ NUM_VTX_TILES-1:0][FLIGHT_W-1:0] queued_r;
  logic      [ NUM_VTX_TILES-1:0]               stale;
  logic      [ NUM_VTX_TILES-1:0]               busy;
  logic      [ NUM_VTX_TILES-1:0]               hit_now;
  logic      [ NUM_VTX_TILES-1:0]               hit_next;

  // allocation
  logic                                         need;
  vtx_tile_t                                    want;
  logic      [ NUM_VTX_TILES-1:0]               same;
  logic      [ NUM_VTX_TILES-1:0]               free;
  logic                                         alloc;
  logic      [   VTX_ENTRY_W-1:0]               alloc_entry;
  logic                                         req_valid_r;
  vtx_req_t                                     req_r;

  // the tiles the walker needs now and next
  assign active = target_r && i_runnable[target_ctx_r];

  always_comb begin
    want_now.eye = target_eye_r;
    want_now.bind_bank = target_bank_r;
    want_now.ctx = target_ctx_r;
    want_now.scale = target_scale_r;
    want_now.tile_x = i_tile.tile_x;
    want_now.tile_y = i_tile.tile_y;
    want_next = want_now;
    want_next.tile_x = i_next.tile_x;
    want_next.tile_y = i_next.tile_y;
  end

  // Drop an entry whose job ends or stops, or whose eye changes a slot owner,
  // because the owners decide which layers were read.
  always_comb begin
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      logic [CTX_W-1:0] ctx;
      ctx = tag_r[k].ctx;
      stale[k] = stale_r[k] || !i_job[ctx].valid || i_ctx_halted[ctx] || i_ctx_drain[ctx]
                 || i_owner_change[tag_r[k].eye];
    end
  end

  // An entry is busy while a group of its tile is between the walker and
  // the mesh stage.
  always_comb begin
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      busy[k] = (queued_r[k] != '0) ||
          (i_s0_valid && i_s0_group.be && (group_tile(i_s0_group) == tag_r[k])) ||
          (i_s1_valid && i_s1_cover.group.be && (group_tile(i_s1_cover.group) == tag_r[k]));
      hit_now[k] = live_r[k] && !stale[k] && (tag_r[k] == want_now);
      hit_next[k] = live_r[k] && !stale[k] && (tag_r[k] == want_next);
    end
  end

  assign o_tile_ready = active && ((hit_now & ready_r) != '0);

  // Fetch the current tile, then the next one into an entry that the
  // current tile does not hold. A dropped entry of the same tile is reused,
  // so no two entries ever carry one tile.
  always_comb begin
    need = 1'b0;
    want = want_now;
    if (active && (hit_now == '0)) begin
      need = 1'b1;
    end else if (active && i_next_valid && o_tile_ready && (hit_next == '0)) begin
      need = 1'b1;
      want = want_next;
    end

    alloc_entry = '0;
    for (int k = NUM_VTX_TILES - 1; k >= 0; k--) begin
      same[k] = live_r[k] && (tag_r[k] == want);
      free[k] = !live_r[k] || (!busy[k] && !fetching_r[k] && !hit_now[k]);
      if (free[k]) begin
        alloc_entry = VTX_ENTRY_W'(k);
      end
    end
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      if (same[k]) begin
        alloc_entry = VTX_ENTRY_W'(k);
      end
    end
    alloc = need && !req_valid_r && (fetching_r == '0) && free[alloc_entry];
  end

  // take the turn's context at each writeback pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= 1'b0;
      target_ctx_r <= '0;
      target_eye_r <= 1'b0;
      target_bank_r <= '0;
      target_scale_r <= '0;
    end else if (i_pick) begin
      target_r <= 1'b1;
      target_ctx_r <= i_pick_ctx;
      target_eye_r <= i_job[i_pick_ctx].eye;
      target_bank_r <= i_pick_bank;
      target_scale_r <= i_job[i_pick_ctx].scale;
    end else if (!i_job[target_ctx_r].valid) begin
      // Forget the turn when its job ends. The next job of the context
      // would otherwise fetch its first tile with the old job's capture bank
      // before its own pick, and keep that entry once the bank matches.
      target_r <= 1'b0;
    end
  end

  // entry states and the groups queued for each entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      tag_r <= '0;
      fetching_r <= '0;
      ready_r <= '0;
      stale_r <= '0;
      queued_r <= '0;
      req_valid_r <= 1'b0;
      req_r <= '0;
    end else begin
      stale_r <= stale;
      if (i_vtx_ready) begin
        req_valid_r <= 1'b0;
      end
      if (i_vtx_done) begin
        fetching_r[i_vtx_done_entry] <= 1'b0;
        ready_r[i_vtx_done_entry] <= 1'b1;
      end
      if (alloc) begin
        live_r[alloc_entry] <= 1'b1;
        tag_r[alloc_entry] <= want;
        fetching_r[alloc_entry] <= 1'b1;
        ready_r[alloc_entry] <= 1'b0;
        stale_r[alloc_entry] <= 1'b0;
        req_valid_r <= 1'b1;
        req_r.entry <= alloc_entry;
        req_r.tile <= want;
        for (int l = 0; l < NUM_LAYERS; l++) begin
          req_r.cleared[l] <= i_bank_clear[NUM_LAYERS*int'(want.eye)+l][want.bind_bank];
        end
      end
      for (int k = 0; k < NUM_VTX_TILES; k++) begin
        queued_r[k] <= queued_r[k] +
            ((i_push && i_s1_cover.group.be && (group_tile(i_s1_cover.group) == tag_r[k])) ?
             FLIGHT_W'(i_push_count) : '0) -
            FLIGHT_W'(i_vtx_used && (i_vtx_used_entry == VTX_ENTRY_W'(k)));
      end
    end
  end

  assign o_vtx_valid = req_valid_r && i_rst_n;
  assign o_vtx = req_r;

  // tile of a writeback group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vtx_tile_t group_tile(input group_t group);
    vtx_tile_t tile;
    tile.eye = group.eye;
    tile.bind_bank = group.bind_bank;
    tile.ctx = group.ctx;
    tile.scale = group.scale;
    tile.tile_x = group.x[COORD_W-1:4];
    tile.tile_y = group.y[COORD_W-1:4];
    return tile;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_one_entry_per_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(live_r[0] && live_r[1] && (tag_r[0] == tag_r[1])));
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vtx_done |-> fetching_r[i_vtx_done_entry]);
  a_used_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vtx_used |-> (queued_r[i_vtx_used_entry] != '0));
  a_no_alloc_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> !(live_r[alloc_entry] && busy[alloc_entry]));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_vtx_valid && !i_vtx_ready) |=> (o_vtx_valid && $stable(
      o_vtx
  )));
`endif

endmodule
