// Slice scheduler and quad walker

module slr_sched
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // shared configuration and slot structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                             i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_cfg_t  [       NUM_CTX-1:0]       i_ctx_cfg,
    input  pose_set_t                            i_pose,
    input  logic      [      NUM_EYES-1:0]       i_pose_bank,
    input  logic      [      NUM_EYES-1:0]       i_pose_pending,
    output logic      [      NUM_EYES-1:0]       o_pose_flip,
    input  bind_set_t                            i_bind,
    input  logic      [      NUM_EYES-1:0]       i_bind_bank,
    input  logic      [      NUM_EYES-1:0]       i_bind_pending,
    output logic      [      NUM_EYES-1:0]       o_bind_flip,
    output logic      [      NUM_EYES-1:0]       o_capture,
    output logic      [      NUM_EYES-1:0][CAPTURE_W-1:0] o_capture_bank,
    output logic      [      NUM_EYES-1:0][NUM_CAPTURE-1:0] o_capture_busy,
    input  owner_t    [NUM_SLOTS_BIND-1:0]       i_slot_owner,
    input  logic      [      NUM_EYES-1:0][15:0] i_lines_consumed,
    output logic      [      NUM_EYES-1:0]       o_lead_low,
    output logic                                 o_pf_valid,
    input  logic                                 i_pf_ready,
    output pf_req_t                              o_pf,
    input  logic      [      NUM_EYES-1:0]       i_pf_done,
    output logic                                 o_slot_valid,
    input  logic                                 i_slot_ready,
    output slot_t                                o_slot,
    input  logic                                 i_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input  job_t      [       NUM_CTX-1:0]       i_job,
    input  logic      [       NUM_CTX-1:0]       i_ctx_drain,
    input  logic      [       NUM_CTX-1:0]       i_ctx_halted,
    input  logic      [       NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] i_stage_free,
    input  logic                                 i_be_pass_valid,
    input  logic      [         CTX_W-1:0]       i_be_pass_ctx,
    output logic      [       NUM_CTX-1:0]       o_ctx_busy
);

  localparam int LEAD_W = 16;
  localparam int CTX_IDX_W = CTX_W;
  localparam logic signed [LEAD_W-1:0] LEAD_ROOM = LEAD_W'(LINE_FIFO_LINES - 2);
  localparam logic [LEAD_W-1:0] ROW_PAIR_LINES = LEAD_W'(2);
  localparam logic signed [LEAD_W-1:0] LEAD_FLOOR = LEAD_W'(2);
  localparam logic signed [LEAD_W-1:0] LEAD_LATE = -LEAD_W'(2);
  localparam logic [COORD_W-1:0] QUAD_STEP = COORD_W'(2);
  localparam logic [COORD_W-1:0] SLICE_STEP = COORD_W'(SLICE_LINES);
  localparam logic [CREDIT_W-1:0] QUAD_CREDITS = CREDIT_W'(SLOTS_PER_QUAD);

  // pipeline between stage 0, coverage and issue
  logic                                                       adv;
  logic                                                       s0_valid_r;
  quad_t                                                      s0_quad_r;
  quad_t                                                      quad_nxt;
  logic                                                       s1_valid;
  cover_t                                                     s1_cover;
  logic        [SLOT_CNT_W-1:0]                               s1_count;
  logic        [   NUM_CTX-1:0][SLOT_CNT_W-1:0]               s1_ctx_inc;
  logic                                                       push;

  // current work unit
  logic                                                       unit_active_r;
  logic                                                       unit_be_r;
  logic                                                       unit_eye_r;
  logic        [ CTX_IDX_W-1:0]                               unit_ctx_r;
  logic        [           1:0]                               unit_scale_r;
  logic        [     TAG_W-1:0]                               unit_tag_r;
  logic        [SET_BANK_W-1:0]                               unit_pose_bank_r;
  logic        [SET_BANK_W-1:0]                               unit_bind_bank_r;
  logic        [   COORD_W-1:0]                               rt_x_r;
  logic        [   COORD_W-1:0]                               rt_y_r;

  // per-eye display state
  logic        [  NUM_EYES-1:0][   COORD_W-1:0]               row_y_r;
  logic        [  NUM_EYES-1:0][    LEAD_W-1:0]               produced_r;
  logic        [  NUM_EYES-1:0][    LEAD_W-1:0]               produced_nxt;
  logic signed [    LEAD_W-1:0]                               lead             [NUM_EYES];
  logic        [  NUM_EYES-1:0]                               rt_pose_bank_r;
  logic        [  NUM_EYES-1:0]                               frame_bind_r;
  logic        [  NUM_EYES-1:0]                               next_bind_r;
  pf_state_e   [  NUM_EYES-1:0]                               pf_state_r;
  logic        [  NUM_EYES-1:0][           7:0]               pf_slice_r;
  logic        [  NUM_EYES-1:0]                               pf_frame_r;
  logic                                                       tie_eye_r;
  logic        [  NUM_EYES-1:0]                               lead_low_r;

  // per-context best-effort state
  be_pos_t     [   NUM_CTX-1:0]                               be_pos_r;
  logic        [   NUM_CTX-1:0]                               be_done_r;
  logic signed [ DEFICIT_W-1:0]                               deficit_r        [ NUM_CTX];
  logic        [   NUM_CTX-1:0][      QW_W-1:0]               grant_r;
  logic        [ CTX_IDX_W-1:0]                               grant_index_r;
  logic        [   NUM_CTX-1:0][   COORD_W-1:0]               dst_w_r;
  logic        [   NUM_CTX-1:0][   COORD_W-1:0]               dst_h_r;
  logic        [   NUM_CTX-1:0][   COORD_W-1:0]               quads_w1_r;
  logic        [   NUM_CTX-1:0][   COORD_W-1:0]               quads_h1_r;
  logic        [ CTX_IDX_W-1:0]                               rr_ptr_r;
  logic        [   NUM_CTX-1:0][  CREDIT_W-1:0]               be_used_r;

  // slots in flight
  logic        [  NUM_EYES-1:0][  SET_BANKS-1:0][FLIGHT_W-1:0] pose_cnt_r;
  logic        [  NUM_EYES-1:0][  SET_BANKS-1:0][FLIGHT_W-1:0] bind_cnt_r;

  // writeback captures, shared by jobs that start with no commit between them
  logic        [   NUM_CTX-1:0]                               cap_held_r;
  logic        [   NUM_CTX-1:0][ CAPTURE_W-1:0]               cap_index_r;
  logic        [   NUM_CTX-1:0]                               cap_eye_r;
  logic        [  NUM_EYES-1:0][NUM_CAPTURE-1:0][CTX_W:0]     cap_refs_r;
  logic        [  NUM_EYES-1:0]                               fresh_r;
  logic        [  NUM_EYES-1:0][ CAPTURE_W-1:0]               fresh_index_r;
  owner_t      [NUM_SLOTS_BIND-1:0]                           owner_seen_r;
  logic        [  NUM_EYES-1:0][NUM_CAPTURE-1:0]              cap_free;
  logic        [  NUM_EYES-1:0]                               cap_avail;
  logic        [  NUM_EYES-1:0][ CAPTURE_W-1:0]               cap_pick;
  logic                                                       cap_start;
  logic                                                       cap_eye;
  logic        [ CAPTURE_W-1:0]                               cap_index;
  logic        [SET_BANK_W-1:0]                               be_bank;
  logic        [   NUM_CTX-1:0][  FLIGHT_W-1:0]               ctx_cnt_r;

  // decision terms
  logic        [  NUM_EYES-1:0]                               due;
  logic        [  NUM_EYES-1:0]                               slice_start;
  logic        [  NUM_EYES-1:0]                               late;
  logic        [  NUM_EYES-1:0]                               pose_free;
  logic        [  NUM_EYES-1:0]                               bind_free;
  logic        [  NUM_EYES-1:0]                               rt_ok;
  logic        [   NUM_CTX-1:0]                               runnable;
  logic        [   NUM_CTX-1:0]                               credit_ok;
  logic        [   NUM_CTX-1:0]                               can_issue;
  logic        [   NUM_CTX-1:0]                               credit_wait;
  logic        [   NUM_CTX-1:0]                               write_ok;
  logic        [   NUM_CTX-1:0]                               passed_r;
  logic        [TURN_WAIT_W-1:0]                              turn_wait_r;
  logic                                                       own_retire;
  logic        [   NUM_CTX-1:0]                               be_ok;
  logic                                                       rt_pick;
  logic                                                       rt_eye;
  logic                                                       be_turn;
  logic                                                       be_pick;
  logic        [ CTX_IDX_W-1:0]                               be_ctx;
  logic        [   NUM_CTX-1:0]                               be_visit;
  logic signed [ DEFICIT_W-1:0]                               deficit_after    [ NUM_CTX];
  logic        [   NUM_CTX-1:0][ CTX_IDX_W-1:0]               rr_order;
  logic                                                       decide;
  logic                                                       gen;
  logic                                                       unit_end;

  // best-effort walk of the current unit
  be_pos_t                                                    pos;
  be_pos_t                                                    pos_nxt;
  logic        [   COORD_W-1:0]                               quads_w1;
  logic        [   COORD_W-1:0]                               quads_h1;
  logic        [    TILE_W-1:0]                               last_tile_x;
  logic        [    TILE_W-1:0]                               last_tile_y;
  logic        [           2:0]                               last_quad_x;
  logic        [           2:0]                               last_quad_y;
  logic                                                       tile_end;
  logic                                                       job_end;
  logic                                                       be_can_gen;
  logic        [   COORD_W-1:0]                               dst_x;
  logic        [   COORD_W-1:0]                               dst_y;
  logic                                                       rt_last;
  logic        [   COORD_W+3:0]                               col0_scaled;
  logic        [   COORD_W+3:0]                               col1_scaled;
  logic        [   COORD_W+3:0]                               row0_scaled;
  logic        [   COORD_W+3:0]                               row1_scaled;

  // prefetch
  logic        [  NUM_EYES-1:0]                               pf_can;
  logic                                                       pf_launch;
  logic                                                       pf_eye;
  logic                                                       pf_bank;
  logic                                                       pf_valid_r;
  pf_req_t                                                    pf_r;

  // coverage stage
  slr_sched_cover u_cover (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv),
      .i_valid     (s0_valid_r),
      .i_quad      (s0_quad_r),
      .i_pose      (i_pose),
      .i_bind      (i_bind),
      .i_slot_owner(i_slot_owner),
      .i_ctx_cfg   (i_ctx_cfg),
      .i_ctx_halted(i_ctx_halted),
      .i_ctx_drain (i_ctx_drain),
      .o_valid     (s1_valid),
      .o_cover     (s1_cover),
      .o_count     (s1_count),
      .o_ctx_inc   (s1_ctx_inc)
  );

  // queue and slot issue
  slr_sched_issue u_issue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .o_ready     (adv),
      .i_cover     (s1_cover),
      .o_slot_valid(o_slot_valid),
      .i_slot_ready(i_slot_ready),
      .o_slot      (o_slot)
  );

  assign push = adv && s1_valid;

  // lead of each eye against the lines the sink has taken
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      lead[e] = $signed(produced_r[e] - i_lines_consumed[e]);
    end
  end

  // flag eyes below the lead floor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_low_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        lead_low_r[e] <= lead[e] < LEAD_FLOOR;
      end
    end
  end

  assign o_lead_low = lead_low_r;

  // check which eyes are due and may start
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      logic old_pose;
      logic old_bind;

      due[e] = (lead[e] < $signed({12'd0, i_glb.lead_target})) && (lead[e] <= LEAD_ROOM);
      slice_start[e] = (row_y_r[e][3:0] == 4'd0);

      // A row pair the sink has already passed is skipped, except a frame's
      // first and last and a slice's first, which the mesh and the sharpen
      // and output stages need to see.
      late[e] = (lead[e] <= LEAD_LATE) && !slice_start[e]
                && (row_y_r[e] + QUAD_STEP < i_glb.height);

      old_pose = !i_pose_bank[e];
      pose_free[e] = (pose_cnt_r[e][old_pose] == '0)
                     && !(s0_valid_r && (s0_quad_r.eye == e[0])
                          && (s0_quad_r.pose_bank == SET_BANK_W'(old_pose)))
                     && !(s1_valid && (s1_cover.quad.eye == e[0])
                          && (s1_cover.quad.pose_bank == SET_BANK_W'(old_pose)));
      old_bind = !i_bind_bank[e];
      bind_free[e] = (bind_cnt_r[e][old_bind] == '0)
                     && !(s0_valid_r && (s0_quad_r.eye == e[0])
                          && (s0_quad_r.bind_bank == SET_BANK_W'(old_bind)))
                     && !(s1_valid && (s1_cover.quad.eye == e[0])
                          && (s1_cover.quad.bind_bank == SET_BANK_W'(old_bind)));

      rt_ok[e] = i_glb.engine_en && i_glb.eye_en[e] && due[e]
                 && (!slice_start[e]
                     || ((pf_state_r[e] == PF_READY) && (!i_pose_pending[e] || pose_free[e])));
    end
  end

  // check which contexts have a job to walk
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      runnable[c] = i_glb.engine_en && i_job[c].valid && i_ctx_cfg[c].open
                    && !i_ctx_halted[c] && !i_ctx_drain[c] && !be_done_r[c];
      credit_ok[c] = (int'(be_used_r[c]) <= BE_CREDITS - SLOTS_PER_QUAD);
    end
  end

  // Keep an entry of the context's writeback staging queue for every quad from
  // its issue until the output frees it, so a writeback quad never waits for
  // room after the filter.
  localparam int STAGE_CNT_W = $clog2(WB_STAGE_QUADS + 1);
  logic [NUM_CTX-1:0][STAGE_CNT_W-1:0] stage_used_r;
  logic [NUM_CTX-1:0]                  stage_ok;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      stage_ok[c] = (int'(stage_used_r[c]) < WB_STAGE_QUADS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_used_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        stage_used_r[c] <= STAGE_CNT_W'(int'(stage_used_r[c])
                                        + int'(gen && unit_be_r && (int'(unit_ctx_r) == c))
                                        - int'(i_stage_free[c]));
      end
    end
  end

  // Check which contexts can issue a writeback quad now. A context held on
  // its writes loses its turn at once, and one that waits only for its own
  // credits may keep it.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      write_ok[c] = stage_ok[c];
      can_issue[c] = credit_ok[c] && write_ok[c];
      credit_wait[c] = !credit_ok[c] && write_ok[c];
    end
  end

  // walk the current best-effort tile
  always_comb begin
    pos = be_pos_r[unit_ctx_r];
    quads_w1 = quads_w1_r[unit_ctx_r];
    quads_h1 = quads_h1_r[unit_ctx_r];
    last_tile_x = TILE_W'(quads_w1 >> 3);
    last_tile_y = TILE_W'(quads_h1 >> 3);
    last_quad_x = (pos.tile_x == last_tile_x) ? quads_w1[2:0] : 3'd7;
    last_quad_y = (pos.tile_y == last_tile_y) ? quads_h1[2:0] : 3'd7;
    tile_end = (pos.quad_x == last_quad_x) && (pos.quad_y == last_quad_y);
    job_end = tile_end && (pos.tile_x == last_tile_x) && (pos.tile_y == last_tile_y);
    dst_x = {pos.tile_x, pos.quad_x, 1'b0};
    dst_y = {pos.tile_y, pos.quad_y, 1'b0};
    be_can_gen = runnable[unit_ctx_r] && can_issue[unit_ctx_r];

    pos_nxt = pos;
    if (pos.quad_x != last_quad_x) begin
      pos_nxt.quad_x = pos.quad_x + 1'b1;
    end else begin
      pos_nxt.quad_x = '0;
      if (pos.quad_y != last_quad_y) begin
        pos_nxt.quad_y = pos.quad_y + 1'b1;
      end else begin
        pos_nxt.quad_y = '0;
        if (pos.tile_x != last_tile_x) begin
          pos_nxt.tile_x = pos.tile_x + 1'b1;
        end else begin
          pos_nxt.tile_x = '0;
          pos_nxt.tile_y = pos.tile_y + 1'b1;
        end
      end
    end
  end

  assign rt_last = (rt_x_r + QUAD_STEP >= i_glb.width);

  // step the current unit
  always_comb begin
    gen = adv && unit_active_r && (!unit_be_r || be_can_gen);
    unit_end = adv && unit_active_r && (unit_be_r ? (!be_can_gen || tile_end) : rt_last);
    decide = adv && (!unit_active_r || unit_end);
  end

  // panel sample points of a writeback quad
  assign col0_scaled = {3'd0, dst_x, 1'b1} << unit_scale_r;
  assign col1_scaled = {3'd0, dst_x[COORD_W-1:1], 2'b11} << unit_scale_r;
  assign row0_scaled = {3'd0, dst_y, 1'b1} << unit_scale_r;
  assign row1_scaled = {3'd0, dst_y[COORD_W-1:1], 2'b11} << unit_scale_r;

  // build the next quad
  always_comb begin
    quad_nxt = '0;
    quad_nxt.be = unit_be_r;
    quad_nxt.eye = unit_eye_r;
    if (unit_be_r) begin
      quad_nxt.x = dst_x;
      quad_nxt.y = dst_y;
      quad_nxt.scale = unit_scale_r;
      quad_nxt.ctx = unit_ctx_r;
      quad_nxt.tag = unit_tag_r;
      quad_nxt.pose_bank = unit_pose_bank_r;
      quad_nxt.bind_bank = unit_bind_bank_r;
      quad_nxt.eof = job_end;
      quad_nxt.col0 = COORD_W'(col0_scaled >> 1);
      quad_nxt.col1 = COORD_W'(col1_scaled >> 1);
      quad_nxt.row0 = COORD_W'(row0_scaled >> 1);
      quad_nxt.row1 = COORD_W'(row1_scaled >> 1);
      quad_nxt.pix_mask[0] = (dst_x < dst_w_r[unit_ctx_r]) && (dst_y < dst_h_r[unit_ctx_r]);
      quad_nxt.pix_mask[1] = ({dst_x[COORD_W-1:1], 1'b1} < dst_w_r[unit_ctx_r])
                             && (dst_y < dst_h_r[unit_ctx_r]);
      quad_nxt.pix_mask[2] = (dst_x < dst_w_r[unit_ctx_r])
                             && ({dst_y[COORD_W-1:1], 1'b1} < dst_h_r[unit_ctx_r]);
      quad_nxt.pix_mask[3] = ({dst_x[COORD_W-1:1], 1'b1} < dst_w_r[unit_ctx_r])
                             && ({dst_y[COORD_W-1:1], 1'b1} < dst_h_r[unit_ctx_r]);
    end else begin
      quad_nxt.x = rt_x_r;
      quad_nxt.y = rt_y_r;
      quad_nxt.pose_bank = unit_pose_bank_r;
      quad_nxt.bind_bank = unit_bind_bank_r;
      quad_nxt.sof = (rt_x_r == '0) && (rt_y_r == '0);
      quad_nxt.eol = rt_last;
      quad_nxt.eof = rt_last && (rt_y_r + QUAD_STEP >= i_glb.height);
      quad_nxt.col0 = rt_x_r;
      quad_nxt.col1 = {rt_x_r[COORD_W-1:1], 1'b1};
      quad_nxt.row0 = rt_y_r;
      quad_nxt.row1 = {rt_y_r[COORD_W-1:1], 1'b1};
      quad_nxt.pix_mask = '1;
    end
  end

  // contexts in round-robin order after the current one
  always_comb begin
    for (int k = 0; k < NUM_CTX; k++) begin
      rr_order[k] = rr_ptr_r + CTX_IDX_W'($unsigned(k + 1));
    end
  end

  // pick the next work unit: a due eye by least lead, else a tile by deficit round robin
  always_comb begin
    rt_pick = 1'b0;
    rt_eye  = 1'b0;
    if (rt_ok[0] && rt_ok[1]) begin
      rt_pick = 1'b1;
      if (lead[0] < lead[1]) begin
        rt_eye = 1'b0;
      end else if (lead[1] < lead[0]) begin
        rt_eye = 1'b1;
      end else begin
        rt_eye = tie_eye_r;
      end
    end else if (rt_ok[0] || rt_ok[1]) begin
      rt_pick = 1'b1;
      rt_eye  = rt_ok[1];
    end

    // A context that finished its job in this cycle is not picked again, and
    // a job that has not started waits for a capture of its eye. A context
    // that is out of credits only keeps its turn until it is passed over.
    for (int c = 0; c < NUM_CTX; c++) begin
      be_ok[c] = runnable[c] && (can_issue[c] || (credit_wait[c] && !passed_r[c]))
                 && !(gen && unit_be_r && job_end && (int'(unit_ctx_r) == c))
                 && (cap_held_r[c] || cap_avail[i_job[c].eye]);
    end

    // keep the current context while it has deficit, else visit the others in turn
    be_turn  = 1'b0;
    be_ctx   = rr_ptr_r;
    be_visit = '0;
    if (be_ok[rr_ptr_r] && (deficit_r[rr_ptr_r] > 0)) begin
      be_turn = 1'b1;
    end else begin
      for (int k = 0; k < NUM_CTX; k++) begin
        if (!be_turn && be_ok[rr_order[k]]) begin
          be_visit[rr_order[k]] = 1'b1;
          if (deficit_after[rr_order[k]] > 0) begin
            be_turn = 1'b1;
            be_ctx  = rr_order[k];
          end
        end
      end
    end

    // A context out of credits keeps its turn while its own slots retire,
    // and the walker idles meanwhile. Passing the turn on at once would hand
    // each returned credit to whichever context owns it, so the shares of
    // contexts held by their own read limits would follow those limits
    // instead of the weights.
    be_pick = be_turn && can_issue[be_ctx];
  end

  // Pass over a context that waits TURN_WAIT_CYCLES for a retire of its own,
  // until one comes, so that a context whose reads stall cannot hold the
  // writeback work of the others for longer.
  assign own_retire = i_retire_valid && i_retire.be;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_wait_r <= '0;
      passed_r <= '0;
    end else begin
      if (be_ok[rr_ptr_r] && (deficit_r[rr_ptr_r] > 0) && credit_wait[rr_ptr_r]
          && !(own_retire && (i_retire.ctx == rr_ptr_r))) begin
        if (int'(turn_wait_r) == TURN_WAIT_CYCLES - 1) begin
          passed_r[rr_ptr_r] <= 1'b1;
          turn_wait_r <= '0;
        end else begin
          turn_wait_r <= turn_wait_r + 1'b1;
        end
      end else begin
        turn_wait_r <= '0;
      end
      if (own_retire) begin
        passed_r[i_retire.ctx] <= 1'b0;
      end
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

  assign o_pose_flip[0] = decide && rt_pick && !rt_eye && slice_start[0] && i_pose_pending[0];
  assign o_pose_flip[1] = decide && rt_pick && rt_eye && slice_start[1] && i_pose_pending[1];

  // lines issued per eye
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      produced_nxt[e] = produced_r[e];
      if (decide && rt_pick && (rt_eye == e[0])) begin
        produced_nxt[e] = produced_r[e] + ROW_PAIR_LINES;
      end
    end
  end

  // stage 0 and the work unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      unit_active_r <= 1'b0;
      unit_be_r <= 1'b0;
      unit_eye_r <= 1'b0;
      unit_ctx_r <= '0;
      unit_scale_r <= '0;
      unit_tag_r <= '0;
      unit_pose_bank_r <= '0;
      unit_bind_bank_r <= '0;
      rt_x_r <= '0;
      rt_y_r <= '0;
      tie_eye_r <= 1'b0;
    end else if (adv) begin
      s0_valid_r <= gen;
      if (gen && !unit_be_r) begin
        rt_x_r <= rt_x_r + QUAD_STEP;
      end
      if (decide) begin
        unit_active_r <= rt_pick ? !late[rt_eye] : be_pick;
        if (rt_pick) begin
          unit_be_r <= 1'b0;
          unit_eye_r <= rt_eye;
          rt_x_r <= '0;
          rt_y_r <= row_y_r[rt_eye];
          tie_eye_r <= !rt_eye;
          if (slice_start[rt_eye]) begin
            unit_pose_bank_r <= SET_BANK_W'(i_pose_bank[rt_eye] ^ i_pose_pending[rt_eye]);
          end else begin
            unit_pose_bank_r <= SET_BANK_W'(rt_pose_bank_r[rt_eye]);
          end
          if (row_y_r[rt_eye] == '0) begin
            unit_bind_bank_r <= SET_BANK_W'(next_bind_r[rt_eye]);
          end else begin
            unit_bind_bank_r <= SET_BANK_W'(frame_bind_r[rt_eye]);
          end
        end else if (be_pick) begin
          unit_be_r <= 1'b1;
          unit_ctx_r <= be_ctx;
          unit_eye_r <= i_job[be_ctx].eye;
          unit_scale_r <= i_job[be_ctx].scale;
          unit_tag_r <= i_job[be_ctx].tag;
          unit_pose_bank_r <= be_bank;
          unit_bind_bank_r <= be_bank;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s0_quad_r <= quad_nxt;
    end
  end

  // per-eye rows, banks and prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_y_r <= '0;
      produced_r <= '0;
      rt_pose_bank_r <= '0;
      frame_bind_r <= '0;
      next_bind_r <= '0;
      pf_slice_r <= '0;
      pf_frame_r <= '1;
      pf_valid_r <= 1'b0;
      pf_r <= '0;
      for (int e = 0; e < NUM_EYES; e++) begin
        pf_state_r[e] <= PF_NEED;
      end
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        produced_r[e] <= produced_nxt[e];

        if (i_pf_done[e] && (pf_state_r[e] == PF_SENT)) begin
          pf_state_r[e] <= PF_READY;
        end

        if (decide && rt_pick && (rt_eye == e[0])) begin
          logic [COORD_W-1:0] next_y;
          next_y = row_y_r[e] + QUAD_STEP;
          row_y_r[e] <= (next_y >= i_glb.height) ? '0 : next_y;
          if (row_y_r[e] == '0) begin
            frame_bind_r[e] <= next_bind_r[e];
          end
          if (slice_start[e]) begin
            logic [COORD_W-1:0] next_slice_y;
            next_slice_y = row_y_r[e] + SLICE_STEP;
            rt_pose_bank_r[e] <= i_pose_bank[e] ^ i_pose_pending[e];
            pf_state_r[e] <= PF_NEED;
            pf_frame_r[e] <= (next_slice_y >= i_glb.height);
            pf_slice_r[e] <= (next_slice_y >= i_glb.height) ? 8'd0 : 8'(next_slice_y >> 4);
          end
        end

        if (pf_launch && (pf_eye == e[0])) begin
          pf_state_r[e] <= PF_SENT;
          if (pf_frame_r[e]) begin
            next_bind_r[e] <= pf_bank;
          end
        end
      end

      if (pf_launch) begin
        pf_valid_r <= 1'b1;
        pf_r.eye   <= pf_eye;
        pf_r.slice <= pf_slice_r[pf_eye];
        pf_r.bank  <= pf_bank;
      end else if (i_pf_ready) begin
        pf_valid_r <= 1'b0;
      end
    end
  end

  // launch one prefetch at a time; a frame's first slice commits the bindings
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pf_can[e] = i_glb.engine_en && i_glb.eye_en[e] && (pf_state_r[e] == PF_NEED)
                  && !(pf_frame_r[e] && i_bind_pending[e] && !bind_free[e]);
    end
    pf_launch = i_rst_n && !pf_valid_r && (pf_can != '0);
    pf_eye = !pf_can[0];
    if (pf_frame_r[pf_eye]) begin
      pf_bank = i_bind_bank[pf_eye] ^ i_bind_pending[pf_eye];
    end else begin
      pf_bank = frame_bind_r[pf_eye];
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      o_bind_flip[e] = pf_launch && (pf_eye == e[0]) && pf_frame_r[e] && i_bind_pending[e];
    end
  end

  assign o_pf_valid = pf_valid_r && i_rst_n;
  assign o_pf = pf_r;

  // best-effort positions, deficits and credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      be_pos_r  <= '0;
      be_done_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        deficit_r[c] <= '0;
      end
      rr_ptr_r  <= '0;
      be_used_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic signed [DEFICIT_W-1:0] deficit;
        logic        [ CREDIT_W-1:0] used;

        if (!i_job[c].valid) begin
          be_pos_r[c]  <= '0;
          be_done_r[c] <= 1'b0;
        end else if (gen && unit_be_r && (int'(unit_ctx_r) == c)) begin
          be_pos_r[c] <= pos_nxt;
          if (job_end) begin
            be_done_r[c] <= 1'b1;
          end
        end

        // grant a quantum on a visit, charge each lookup pass
        deficit = deficit_r[c];
        if (decide && !rt_pick && be_visit[c]) begin
          deficit = deficit_after[c];
        end
        if (i_be_pass_valid && (int'(i_be_pass_ctx) == c)) begin
          deficit = deficit - $signed(DEFICIT_W'(1));
        end

        // keep the deficit between jobs, since the cap bounds it
        if (i_ctx_cfg[c].open && !i_ctx_halted[c]) begin
          deficit_r[c] <= deficit;
        end else begin
          deficit_r[c] <= '0;
        end

        // reserve a whole quad at stage 0, refund the unused part at the queue
        used = be_used_r[c];
        if (gen && unit_be_r && (int'(unit_ctx_r) == c)) begin
          used = used + QUAD_CREDITS;
        end
        if (push && s1_cover.quad.be && (int'(s1_cover.quad.ctx) == c)) begin
          used = used - QUAD_CREDITS + CREDIT_W'(s1_count);
        end
        if (i_retire_valid && i_retire.be && (int'(i_retire.ctx) == c)) begin
          used = used - 1'b1;
        end
        be_used_r[c] <= used;
      end
      if (decide && !rt_pick && be_turn) begin
        rr_ptr_r <= be_ctx;
      end
    end
  end

  // A capture is free once no job holds it and no quad of it is left in the
  // engine. The eye's fresh capture still matches its active banks, so a job
  // that starts now shares it.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      cap_pick[e] = '0;
      for (int k = NUM_CAPTURE - 1; k >= 0; k--) begin
        logic [SET_BANK_W-1:0] bank;
        bank = SET_BANK_W'(2 + k);
        cap_free[e][k] = (cap_refs_r[e][k] == '0)
                         && (pose_cnt_r[e][2+k] == '0) && (bind_cnt_r[e][2+k] == '0)
                         && !(s0_valid_r && s0_quad_r.be && (s0_quad_r.eye == e[0])
                              && (s0_quad_r.pose_bank == bank))
                         && !(s1_valid && s1_cover.quad.be && (s1_cover.quad.eye == e[0])
                              && (s1_cover.quad.pose_bank == bank));
        if (cap_free[e][k]) begin
          cap_pick[e] = CAPTURE_W'(k);
        end
      end
      cap_avail[e] = fresh_r[e] || (cap_free[e] != '0);
    end

    cap_eye = i_job[be_ctx].eye;
    cap_start = decide && !rt_pick && be_pick && !cap_held_r[be_ctx];
    if (cap_held_r[be_ctx]) begin
      cap_index = cap_index_r[be_ctx];
    end else if (fresh_r[cap_eye]) begin
      cap_index = fresh_index_r[cap_eye];
    end else begin
      cap_index = cap_pick[cap_eye];
    end
    be_bank = SET_BANK_W'(2 + int'(cap_index));

    for (int e = 0; e < NUM_EYES; e++) begin
      o_capture[e] = cap_start && (cap_eye == e[0]) && !fresh_r[e];
      o_capture_bank[e] = cap_index;
    end
  end

  assign o_capture_busy = ~cap_free;

  // hold, share and release captures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_held_r <= '0;
      cap_index_r <= '0;
      cap_eye_r <= '0;
      cap_refs_r <= '0;
      fresh_r <= '0;
      fresh_index_r <= '0;
      owner_seen_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int k = 0; k < NUM_CAPTURE; k++) begin
          logic [CTX_W:0] refs;
          refs = cap_refs_r[e][k];
          if (cap_start && (cap_eye == e[0]) && (int'(cap_index) == k)) begin
            refs = refs + 1'b1;
          end
          for (int c = 0; c < NUM_CTX; c++) begin
            if (cap_held_r[c] && !i_job[c].valid && (cap_eye_r[c] == e[0])
                && (int'(cap_index_r[c]) == k)) begin
              refs = refs - 1'b1;
            end
          end
          cap_refs_r[e][k] <= refs;
        end

        // any commit or owner change of the eye ends sharing
        if (o_pose_flip[e] || o_bind_flip[e]
            || (owner_seen_r[NUM_LAYERS*e+:NUM_LAYERS] != i_slot_owner[NUM_LAYERS*e+:NUM_LAYERS])) begin
          fresh_r[e] <= 1'b0;
        end else if (o_capture[e]) begin
          fresh_r[e] <= 1'b1;
          fresh_index_r[e] <= o_capture_bank[e];
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (!i_job[c].valid) begin
          cap_held_r[c] <= 1'b0;
        end else if (cap_start && (int'(be_ctx) == c)) begin
          cap_held_r[c] <= 1'b1;
          cap_index_r[c] <= cap_index;
          cap_eye_r[c] <= cap_eye;
        end
      end
      owner_seen_r <= i_slot_owner;
    end
  end

  // job sizes and quantum grants, one context per cycle for the multiply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_index_r <= '0;
      grant_r <= '0;
      dst_w_r <= '0;
      dst_h_r <= '0;
      quads_w1_r <= '0;
      quads_h1_r <= '0;
    end else begin
      grant_index_r <= grant_index_r + 1'b1;
      grant_r[grant_index_r] <= QW_W'(i_glb.be_quantum) * QW_W'(i_ctx_cfg[grant_index_r].weight);
      for (int c = 0; c < NUM_CTX; c++) begin
        dst_w_r[c] <= i_glb.width >> i_job[c].scale;
        dst_h_r[c] <= i_glb.height >> i_job[c].scale;
        quads_w1_r[c] <= (i_glb.width >> ({1'b0, i_job[c].scale} + 3'd1)) - 1'b1;
        quads_h1_r[c] <= (i_glb.height >> ({1'b0, i_job[c].scale} + 3'd1)) - 1'b1;
      end
    end
  end

  // count slots in flight from queue entry to retire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pose_cnt_r <= '0;
      bind_cnt_r <= '0;
      ctx_cnt_r  <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int b = 0; b < SET_BANKS; b++) begin
          logic [FLIGHT_W-1:0] pose_count;
          logic [FLIGHT_W-1:0] bind_count;

          pose_count = pose_cnt_r[e][b];
          bind_count = bind_cnt_r[e][b];
          if (push && (s1_cover.quad.eye == e[0])) begin
            if (s1_cover.quad.pose_bank == b[SET_BANK_W-1:0]) begin
              pose_count = pose_count + FLIGHT_W'(s1_count);
            end
            if (s1_cover.quad.bind_bank == b[SET_BANK_W-1:0]) begin
              bind_count = bind_count + FLIGHT_W'(s1_count);
            end
          end
          if (i_retire_valid && (i_retire.eye == e[0])) begin
            if (i_retire.pose_bank == b[SET_BANK_W-1:0]) begin
              pose_count = pose_count - 1'b1;
            end
            if (i_retire.bind_bank == b[SET_BANK_W-1:0]) begin
              bind_count = bind_count - 1'b1;
            end
          end
          pose_cnt_r[e][b] <= pose_count;
          bind_cnt_r[e][b] <= bind_count;
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        logic [FLIGHT_W-1:0] count;
        count = ctx_cnt_r[c];
        if (push) begin
          count = count + FLIGHT_W'(s1_ctx_inc[c]);
        end
        if (i_retire_valid && (int'(i_retire.ctx) == c) && slot_counts_busy(i_retire)) begin
          count = count - 1'b1;
        end
        ctx_cnt_r[c] <= count;
      end
    end
  end

  // busy from stage 0 to retire
  // A draining context stops generating in the cycle its drain is seen, so a loaded unit
  // needs no term of its own. Display quads in stage 0 take fill in the coverage stage.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (ctx_cnt_r[c] != '0) || (s1_ctx_inc[c] != '0)
                      || (s0_valid_r && s0_quad_r.be && (int'(s0_quad_r.ctx) == c));
    end
  end

`ifndef SYNTHESIS
  logic [NUM_EYES-1:0]              order_known_r;
  logic [NUM_EYES-1:0][COORD_W-1:0] order_x_r;
  logic [NUM_EYES-1:0][COORD_W-1:0] order_y_r;
  logic                             rt_first;
  logic                             rt_in_order;
  logic                             retire_pose_ok;
  logic                             retire_bind_ok;
  logic                             retire_ctx_ok;
  logic                             retire_credit_ok;

  // expected next display quad per eye
  assign rt_first = o_slot_valid && i_slot_ready && !o_slot.be && o_slot.first;
  assign rt_in_order = !order_known_r[o_slot.eye]
                       || ((o_slot.x == order_x_r[o_slot.eye]) && (o_slot.y == order_y_r[o_slot.eye]))
                       || ((o_slot.x == '0) && (o_slot.y == '0))
                       || ((o_slot.x == '0) && (order_x_r[o_slot.eye] == '0)
                           && (o_slot.y > order_y_r[o_slot.eye]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_known_r <= '0;
    end else if (o_slot_valid && i_slot_ready && !o_slot.be && o_slot.last) begin
      order_known_r[o_slot.eye] <= 1'b1;
      if (o_slot.eof) begin
        order_x_r[o_slot.eye] <= '0;
        order_y_r[o_slot.eye] <= '0;
      end else if (o_slot.eol) begin
        order_x_r[o_slot.eye] <= '0;
        order_y_r[o_slot.eye] <= o_slot.y + QUAD_STEP;
      end else begin
        order_x_r[o_slot.eye] <= o_slot.x + QUAD_STEP;
        order_y_r[o_slot.eye] <= o_slot.y;
      end
    end
  end

  assign retire_pose_ok = (pose_cnt_r[i_retire.eye][i_retire.pose_bank] != '0)
                          || (push && (s1_cover.quad.eye == i_retire.eye)
                              && (s1_cover.quad.pose_bank == i_retire.pose_bank));
  assign retire_bind_ok = (bind_cnt_r[i_retire.eye][i_retire.bind_bank] != '0)
                          || (push && (s1_cover.quad.eye == i_retire.eye)
                              && (s1_cover.quad.bind_bank == i_retire.bind_bank));
  assign retire_ctx_ok = !slot_counts_busy(i_retire)
                         || (ctx_cnt_r[i_retire.ctx] != '0)
                         || (push && (s1_ctx_inc[i_retire.ctx] != '0));
  assign retire_credit_ok = !i_retire.be || (be_used_r[i_retire.ctx] != '0);

  a_rt_raster_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rt_first |-> rt_in_order);
  a_pose_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_pose_ok);
  a_bind_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_bind_ok);
  a_ctx_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_ctx_ok);
  a_credit_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_credit_ok);
  a_pf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pf_valid && !i_pf_ready) |=> (o_pf_valid && $stable(
      o_pf
  )));
  a_pose_flip_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pose_flip));
  a_bind_flip_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bind_flip));
  a_pf_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pf_done[0] |-> (pf_state_r[0] == PF_SENT));
  a_pf_done_expected_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pf_done[1] |-> (pf_state_r[1] == PF_SENT));
  a_one_unit_quad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen |-> unit_active_r);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_credit_check
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(be_used_r[c]) <= BE_CREDITS);
    a_stage_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(stage_used_r[c]) <= WB_STAGE_QUADS);
    a_stage_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_stage_free[c]) <= int'(stage_used_r[c]));
  end
`endif

endmodule
