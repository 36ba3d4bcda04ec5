// Texel cache tags and line state of one bank

module slr_tcache_tag_bank
  import slr_pkg::*;
  import slr_tcache_pkg::*;
#(
    localparam int PAIR_W = COORD_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // pass entering the tag stage, with the line it took here earlier
    input logic                   i_load,
    // The used and row1 fields of the request are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t              i_load_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   i_load_eye,
    input logic                   i_load_be,
    input logic      [LINE_W-1:0] i_load_line,

    // pass in the tag stage
    input  logic                            i_want,
    input  logic [   CTX_W-1:0]             i_ctx,
    input  logic [ TC_WAYS-1:0]             i_way_mask,
    input  logic [  PAIR_W-1:0]             i_pass_pair,
    input  logic [NUM_EYES-1:0]             i_pair_moved,
    input  logic [NUM_EYES-1:0][PAIR_W-1:0] i_eye_pair,
    output logic                            o_hit,
    output logic                            o_victim_found,

    // commit of this bank
    input  logic              i_commit,
    input  logic              i_park,
    output logic [LINE_W-1:0] o_commit_line,
    output logic [LINE_W-1:0] o_line,

    // line completion and pins released by the data read
    input logic              i_done,
    input logic [LINE_W-1:0] i_done_line,
    input logic              i_unpin,
    input logic [LINE_W-1:0] i_unpin_line,

    // contexts halted or being cleared
    input  logic [NUM_CTX-1:0] i_ctx_halted,
    input  logic [NUM_CTX-1:0] i_clearing,
    output logic [NUM_CTX-1:0] o_line_live,

    // best-effort marks
    input  logic [EPOCH_W-1:0] i_epoch,
    output logic               o_hit_mark,
    output logic               o_done_mark,
    output logic [  CTX_W-1:0] o_done_owner,
    output logic [EPOCH_W-1:0] o_done_epoch,

    // surface-key sweep
    input  logic       i_sweep_active,
    input  logic [7:0] i_sweep_key,
    output logic       o_sweep_live,

    output line_state_e [BANK_LINES-1:0] o_line_state
);

  localparam int KEY_W = 3 + WAY_W;

  // pass in the stage
  logic        [     SET_W-1:0]                         pass_set_r;
  line_tag_t                                            pass_tag_r;
  logic                                                 pass_reuse_r;
  logic                                                 pass_eye_r;
  logic                                                 pass_be_r;
  logic                                                 fresh_r;
  logic                                                 forward_r;

  logic        [ TAG_ROW_W-1:0]                         held_r;
  logic        [    LINE_W-1:0]                         line_r;
  logic        [ TAG_ROW_W-1:0]                         wr_prev_row_r;

  line_state_e [BANK_LINES-1:0]                         state_r;
  logic        [BANK_LINES-1:0][  CTX_W-1:0]            owner_r;
  logic        [BANK_LINES-1:0][  PIN_W-1:0]            pins_r;
  logic        [BANK_LINES-1:0]                         reuse_r;
  logic        [BANK_LINES-1:0]                         eye_r;
  logic        [BANK_LINES-1:0]                         be_r;
  logic        [BANK_LINES-1:0]                         pair_odd_r;
  logic        [BANK_LINES-1:0][        7:0]            key_r;
  logic        [BANK_LINES-1:0]                         mark_r;
  logic        [BANK_LINES-1:0][EPOCH_W-1:0]            mark_epoch_r;
  logic        [ BANK_SETS-1:0][TC_WAYS-1:0][WAY_W-1:0] age_r;

  logic        [  NUM_EYES-1:0]                         pair_step;
  logic        [BANK_LINES-1:0]                         aged;
  logic        [BANK_LINES-1:0]                         kept_pair;
  logic        [BANK_LINES-1:0]                         swept;

  // lines of every set, ranked for the compare
  logic        [BANK_LINES-1:0]                         line_held;
  logic        [BANK_LINES-1:0]                         line_spare;
  logic        [BANK_LINES-1:0][  KEY_W-1:0]            line_key;

  // ways of the pass's set
  logic        [ BANK_SETS-1:0]                         set_here;
  logic        [   TC_WAYS-1:0]                         way_hit;
  logic        [   TC_WAYS-1:0]                         way_qualify;
  logic        [   TC_WAYS-1:0]                         way_fresh_mark;
  logic        [   TC_WAYS-1:0][  KEY_W-1:0]            way_key;
  logic        [   TC_WAYS-1:0][  WAY_W-1:0]            way_age;
  logic        [   TC_WAYS-1:0]                         victim;
  logic        [   TC_WAYS-1:0]                         take;
  logic        [BANK_LINES-1:0]                         line_take;

  logic        [ TAG_ROW_W-1:0]                         ram_row;
  logic        [ TAG_ROW_W-1:0]                         row;
  logic        [     WAY_W-1:0]                         victim_way;
  logic                                                 miss;
  logic        [     WAY_W-1:0]                         commit_way;
  logic        [ TAG_ROW_W-1:0]                         tag_wdata;
  logic                                                 done_hit;
  logic                                                 mark;

  assign o_line_state = state_r;

  // read the tag row for the pass behind
  slr_ram_1r1w #(
      .DEPTH(BANK_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (miss),
      .i_waddr(pass_set_r),
      .i_wdata(tag_wdata),
      .i_re   (1'b1),
      .i_raddr(i_load_req.set),
      .o_rdata(ram_row)
  );

  // Keep the pass's request in this bank, so the compare starts at flops.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      pass_set_r   <= i_load_req.set;
      pass_tag_r   <= i_load_req.tag;
      pass_reuse_r <= i_load_req.reuse;
      pass_eye_r   <= i_load_eye;
      pass_be_r    <= i_load_be;
    end
  end

  // The RAM returns a row without the write of the cycle it was read in, so
  // the first cycle of a pass takes that write from the copy kept here. A
  // stalled pass keeps its row, which stays current because only this stage
  // writes tags and a bank it has not committed is never written meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r   <= 1'b0;
      forward_r <= 1'b0;
    end else begin
      fresh_r   <= i_load;
      forward_r <= miss && (i_load_req.set == pass_set_r);
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= row;
    wr_prev_row_r <= tag_wdata;
  end

  always_comb begin
    if (!fresh_r) begin
      row = held_r;
    end else if (forward_r) begin
      row = wr_prev_row_r;
    end else begin
      row = ram_row;
    end
  end

  // Take invalid lines, then unpredicted ones oldest first, then kept
  // best-effort lines. Kept display lines go newest first, this eye's ahead
  // of the other eye's, because the oldest one is needed soonest and LRU
  // would evict every line just before its reuse.
  always_comb begin
    for (int s = 0; s < BANK_SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        logic [LINE_W-1:0] line;
        logic [ WAY_W-1:0] age;

        line = {s[SET_W-1:0], w[WAY_W-1:0]};
        age = age_r[s][w];
        line_held[line] = (state_r[line] == LINE_VALID) || (state_r[line] == LINE_PENDING);
        line_spare[line] = (state_r[line] != LINE_PENDING) && (pins_r[line] == '0);
        if (state_r[line] == LINE_INVALID) begin
          line_key[line] = {3'd5, age};
        end else if (!reuse_r[line]) begin
          line_key[line] = {3'd4, age};
        end else if (be_r[line]) begin
          line_key[line] = {3'd3, age};
        end else if (!pass_be_r && (eye_r[line] == pass_eye_r)) begin
          line_key[line] = {3'd2, ~age};
        end else begin
          line_key[line] = {3'd1, ~age};
        end
      end
    end
  end

  // pick out the ways of the pass's set
  always_comb begin
    for (int s = 0; s < BANK_SETS; s++) begin
      set_here[s] = (pass_set_r == s[SET_W-1:0]);
    end
    for (int w = 0; w < TC_WAYS; w++) begin
      logic [LINE_W-1:0] line;

      line = {pass_set_r, w[WAY_W-1:0]};
      way_hit[w] = line_held[line] && (row[w*LINE_TAG_W+:LINE_TAG_W] == pass_tag_r);
      way_qualify[w] = i_way_mask[w] && line_spare[line];
      way_fresh_mark[w] = (state_r[line] == LINE_PENDING) && !mark_r[line];
      way_key[w] = line_key[line];
      way_age[w] = age_r[pass_set_r][w];
    end
  end

  // Compare every pair of ways at once. Ties go to the lower way, as in a
  // scan that replaces its pick only on a higher key.
  always_comb begin
    logic [TC_WAYS-1:0][TC_WAYS-1:0] lower_ahead;

    lower_ahead = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      for (int v = w + 1; v < TC_WAYS; v++) begin
        lower_ahead[w][v] = (way_key[w] >= way_key[v]);
      end
    end
    for (int w = 0; w < TC_WAYS; w++) begin
      victim[w] = way_qualify[w];
      for (int v = 0; v < TC_WAYS; v++) begin
        if ((v < w) && way_qualify[v] && lower_ahead[v][w]) begin
          victim[w] = 1'b0;
        end
        if ((v > w) && way_qualify[v] && !lower_ahead[w][v]) begin
          victim[w] = 1'b0;
        end
      end
    end
  end

  assign o_hit = (way_hit != '0);
  assign o_victim_found = (way_qualify != '0);
  assign take = o_hit ? way_hit : victim;

  always_comb begin
    victim_way = '0;
    commit_way = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (victim[w]) begin
        victim_way = victim_way | w[WAY_W-1:0];
      end
      if (take[w]) begin
        commit_way = commit_way | w[WAY_W-1:0];
      end
    end
    for (int s = 0; s < BANK_SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        line_take[{s[SET_W-1:0], w[WAY_W-1:0]}] = set_here[s] && take[w];
      end
    end
  end

  // A line of a pass that commits without a hit is new.
  assign miss = i_commit && !o_hit;
  assign o_commit_line = {pass_set_r, commit_way};
  assign o_line = i_commit ? o_commit_line : line_r;

  // remember the committed line
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      line_r <= i_load_line;
    end else if (i_commit) begin
      line_r <= o_commit_line;
    end
  end

  // write the tag of a new line
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      tag_wdata[w*LINE_TAG_W+:LINE_TAG_W] = victim[w] ? pass_tag_r : row[w*LINE_TAG_W+:LINE_TAG_W];
    end
  end

  // Release a display line's prediction as soon as its eye is two row pairs
  // past the line's last use. A line records only the parity of that row
  // pair, which is enough while its eye steps one row pair at a time, so
  // any other move of the eye (a new frame, skipped row pairs) releases
  // every display line of the eye.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pair_step[e] = (i_pass_pair == i_eye_pair[e] + PAIR_W'(1));
    end
    for (int l = 0; l < BANK_LINES; l++) begin
      aged[l] = !be_r[l] && i_pair_moved[eye_r[l]]
          && (!pair_step[eye_r[l]] || (pair_odd_r[l] == i_pass_pair[0]));
    end
  end

  // A display line keeps a prediction made earlier in the same row pair of
  // its eye, because the next pass to touch it may lie beside the pass that
  // will use it again.
  always_comb begin
    for (int l = 0; l < BANK_LINES; l++) begin
      kept_pair[l] = reuse_r[l] && !aged[l] && !pass_be_r && !be_r[l] && (eye_r[l] == pass_eye_r)
          && (pair_odd_r[l] == i_pass_pair[0]);
    end
  end

  // find contexts that still hold lines
  always_comb begin
    o_line_live = '0;
    for (int l = 0; l < BANK_LINES; l++) begin
      if (state_r[l] != LINE_INVALID) begin
        o_line_live[owner_r[l]] = 1'b1;
      end
    end
  end

  // Mark a line when a best-effort pass pins it while it is pending. Only
  // the first pin marks it, and that pin comes from the context's oldest
  // group that needs the line, so the mark names the epoch to wait for.
  assign done_hit = i_done && (i_done_line[LINE_W-1:WAY_W] == pass_set_r)
      && way_hit[i_done_line[WAY_W-1:0]];
  assign o_hit_mark = ((way_hit & way_fresh_mark) != '0) && !done_hit;
  assign mark = i_commit && !i_park && pass_be_r && (!o_hit || o_hit_mark);

  assign o_done_mark = mark_r[i_done_line];
  assign o_done_owner = owner_r[i_done_line];
  assign o_done_epoch = mark_epoch_r[i_done_line];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      for (int l = 0; l < BANK_LINES; l++) begin
        if (mark && line_take[l]) begin
          mark_r[l] <= 1'b1;
        end else if (state_r[l] != LINE_PENDING) begin
          mark_r[l] <= 1'b0;
        end else if (i_done && (i_done_line == l[LINE_W-1:0])) begin
          mark_r[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < BANK_LINES; l++) begin
      if (mark && line_take[l]) begin
        mark_epoch_r[l] <= i_epoch;
      end
    end
  end

  // update line state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < BANK_LINES; l++) begin
        state_r[l] <= LINE_INVALID;
        owner_r[l] <= '0;
        pins_r[l] <= '0;
        reuse_r[l] <= 1'b0;
        eye_r[l] <= 1'b0;
        be_r[l] <= 1'b0;
        pair_odd_r[l] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < BANK_LINES; l++) begin
        logic here;
        logic touch;
        logic release_pin;

        // A parked pass keeps its allocations but takes no pin.
        here = i_commit && line_take[l];
        touch = here && !i_park;
        release_pin = i_unpin && (i_unpin_line == l[LINE_W-1:0]);
        pins_r[l] <= pins_r[l] + PIN_W'(touch) - PIN_W'(release_pin);
        if (touch) begin
          reuse_r[l] <= pass_reuse_r || kept_pair[l];
          eye_r[l] <= pass_eye_r;
          be_r[l] <= pass_be_r;
          pair_odd_r[l] <= i_pass_pair[0];
        end else if (aged[l]) begin
          reuse_r[l] <= 1'b0;
        end

        if (here && !o_hit) begin
          state_r[l] <= LINE_PENDING;
          owner_r[l] <= i_ctx;
        end else if (swept[l] && !here && (pins_r[l] == '0) && (state_r[l] == LINE_VALID)) begin
          state_r[l] <= LINE_INVALID;
        end else if (i_done && (i_done_line == l[LINE_W-1:0])) begin
          state_r[l] <= LINE_VALID;
        end else if ((state_r[l] == LINE_PENDING) && i_ctx_halted[owner_r[l]]) begin
          // drop a pending line of a halted context with its MSHR
          state_r[l] <= LINE_INVALID;
        end else if (i_clearing[owner_r[l]] && !touch && (pins_r[l] == '0)
                     && (state_r[l] == LINE_VALID)) begin
          state_r[l] <= LINE_INVALID;
        end
      end
    end
  end

  // keep the surface key of every line
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < BANK_LINES; l++) begin
      if (miss && line_take[l]) begin
        key_r[l] <= pass_tag_r.surface;
      end
    end
  end

  // find lines of the swept key, in any state
  always_comb begin
    o_sweep_live = 1'b0;
    for (int l = 0; l < BANK_LINES; l++) begin
      swept[l] = i_sweep_active && (key_r[l] == i_sweep_key);
      o_sweep_live = o_sweep_live || (swept[l] && (state_r[l] != LINE_INVALID));
    end
  end

  // age the ways, a permutation in every set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < BANK_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          age_r[s][w] <= w[WAY_W-1:0];
        end
      end
    end else if (i_commit) begin
      logic [WAY_W-1:0] commit_age;

      commit_age = '0;
      for (int w = 0; w < TC_WAYS; w++) begin
        if (take[w]) begin
          commit_age = commit_age | way_age[w];
        end
      end
      for (int w = 0; w < TC_WAYS; w++) begin
        if (take[w]) begin
          age_r[pass_set_r][w] <= '0;
        end else if (way_age[w] < commit_age) begin
          age_r[pass_set_r][w] <= way_age[w] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic                                 row_stale;
  logic                                 line_twice;
  logic [ BANK_SETS-1:0][TAG_ROW_W-1:0] shadow_r;
  logic [BANK_LINES-1:0][   PAIR_W-1:0] pair_shadow_r;
  logic                                 kept_far;
  logic [     KEY_W-1:0]                scan_best;
  logic                                 scan_found;
  logic [     WAY_W-1:0]                scan_way;

  // keep the whole row pair of each line's last use
  always_ff @(posedge i_clk) begin
    if (i_commit && !i_park) begin
      pair_shadow_r[o_commit_line] <= i_pass_pair;
    end
  end

  always_comb begin
    kept_far = 1'b0;
    for (int l = 0; l < BANK_LINES; l++) begin
      if (reuse_r[l] && !be_r[l] && ((i_eye_pair[eye_r[l]] - pair_shadow_r[l]) > PAIR_W'(1))) begin
        kept_far = 1'b1;
      end
    end
  end

  a_kept_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kept_far);

  // pick the victim again by a scan of the ways, lowest first
  always_comb begin
    scan_found = 1'b0;
    scan_best  = '0;
    scan_way   = '0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (way_qualify[w] && (!scan_found || (way_key[w] > scan_best))) begin
        scan_found = 1'b1;
        scan_best  = way_key[w];
        scan_way   = w[WAY_W-1:0];
      end
    end
  end

  a_victim_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_found |-> ($onehot(
      victim
  ) && (victim_way == scan_way)));
  a_hit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_want |-> $onehot0(way_hit));

  // copy the tag RAM in flops to check the rows the compare uses
  always_ff @(posedge i_clk) begin
    if (miss) begin
      shadow_r[pass_set_r] <= tag_wdata;
    end
  end

  always_comb begin
    row_stale = 1'b0;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (i_want && (state_r[{pass_set_r, w[WAY_W-1:0]}] inside {LINE_VALID, LINE_PENDING})
          && (row[w*LINE_TAG_W+:LINE_TAG_W] != shadow_r[pass_set_r][w*LINE_TAG_W+:LINE_TAG_W])) begin
        row_stale = 1'b1;
      end
    end
    line_twice = 1'b0;
    for (int v = 0; v < TC_WAYS; v++) begin
      for (int w = v + 1; w < TC_WAYS; w++) begin
        if ((state_r[{pass_set_r, WAY_W'(v)}] inside {LINE_VALID, LINE_PENDING})
            && (state_r[{pass_set_r, w[WAY_W-1:0]}] inside {LINE_VALID, LINE_PENDING})
            && (row[v*LINE_TAG_W+:LINE_TAG_W] == row[w*LINE_TAG_W+:LINE_TAG_W])) begin
          line_twice = i_want;
        end
      end
    end
  end

  a_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !row_stale);
  a_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_twice);
  a_pin_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unpin |-> (pins_r[i_unpin_line] != '0));
  a_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> (state_r[i_done_line] == LINE_PENDING));
`endif

endmodule
