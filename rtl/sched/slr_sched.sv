// Slice scheduler

module slr_sched
  import slr_pkg::*;
  import slr_sched_pkg::*;
#(
    parameter int FRAME_START_QUADS = 0,
    parameter int SLICE_START_QUADS = 96,
    parameter int RT_BACKLOG_QUADS  = 1536
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  glb_cfg_t                                            i_glb,
    input  ctx_cfg_t  [       NUM_CTX-1:0]                      i_ctx_cfg,
    input  pose_set_t                                           i_pose,
    input  logic      [      NUM_EYES-1:0]                      i_pose_bank,
    input  logic      [      NUM_EYES-1:0]                      i_pose_pending,
    output logic      [      NUM_EYES-1:0]                      o_pose_flip,
    input  bind_set_t                                           i_bind,
    input  logic      [      NUM_EYES-1:0]                      i_bind_bank,
    input  logic      [      NUM_EYES-1:0]                      i_bind_pending,
    output logic      [      NUM_EYES-1:0]                      o_bind_flip,
    output logic      [      NUM_EYES-1:0]                      o_capture,
    output logic      [      NUM_EYES-1:0][      CAPTURE_W-1:0] o_capture_bank,
    output logic      [      NUM_EYES-1:0][    NUM_CAPTURE-1:0] o_capture_busy,
    input  owner_t    [NUM_SLOTS_BIND-1:0]                      i_slot_owner,
    input  logic      [      NUM_EYES-1:0][               15:0] i_lines_consumed,
    input  logic      [      NUM_EYES-1:0]                      i_quad_taken,
    output logic                                                o_pf_valid,
    input  logic                                                i_pf_ready,
    output pf_req_t                                             o_pf,
    input  logic      [      NUM_EYES-1:0]                      i_pf_done,
    output logic                                                o_vtx_valid,
    input  logic                                                i_vtx_ready,
    output vtx_req_t                                            o_vtx,
    input  logic                                                i_vtx_done,
    input  logic      [   VTX_ENTRY_W-1:0]                      i_vtx_done_entry,
    input  logic                                                i_vtx_used,
    input  logic      [   VTX_ENTRY_W-1:0]                      i_vtx_used_entry,
    output logic                                                o_slot_valid,
    input  logic                                                i_slot_ready,
    output slot_t                                               o_slot,
    input  logic                                                i_retire_valid,
    input  slot_t                                               i_retire,
    input  job_t      [       NUM_CTX-1:0]                      i_job,
    input  logic      [       NUM_CTX-1:0]                      i_ctx_drain,
    input  logic      [       NUM_CTX-1:0]                      i_ctx_halted,
    input  logic      [       NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] i_stage_free,
    input  logic                                                i_be_pass_valid,
    input  logic      [         CTX_W-1:0]                      i_be_pass_ctx,
    output logic      [       NUM_CTX-1:0]                      o_ctx_busy
);

  // registered configuration
  glb_cfg_t                                                     glb_r;
  ctx_cfg_t [       NUM_CTX-1:0]                                ctx_cfg_r;
  owner_t   [NUM_SLOTS_BIND-1:0]                                slot_owner_r;

  // walker, coverage and issue
  logic                                                         adv;
  logic                                                         decide;
  logic                                                         rt_unit;
  logic     [    LIVE_CNT_W-1:0]                                rt_quads;
  logic                                                         gen;
  logic                                                         gen_be;
  logic                                                         gen_eye;
  logic     [         CTX_W-1:0]                                gen_ctx;
  logic     [    LIVE_CNT_W-1:0]                                gen_quads;
  logic                                                         gen_job_end;
  logic                                                         s0_valid;
  group_t                                                       s0_group;
  sample_t                                                      s0_sample;
  logic                                                         s1_valid;
  cover_t                                                       s1_cover;
  logic     [    SLOT_CNT_W-1:0]                                s1_count;
  logic     [       NUM_CTX-1:0][ SLOT_CNT_W-1:0]               s1_ctx_inc;
  logic                                                         push;

  // real-time issue, of which rt_ok and produced are read by the grant
  // properties and skip by the coverage points
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      NUM_EYES-1:0]                                rt_ok;
  logic     [      NUM_EYES-1:0][     LEAD_W-1:0]               produced;
  logic     [      NUM_EYES-1:0]                                skip;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                         rt_pick;
  logic                                                         rt_eye;
  logic     [      NUM_EYES-1:0][    COORD_W-1:0]               row_y;
  logic     [      NUM_EYES-1:0][     SKIP_W-1:0]               pair_skip;
  logic     [      NUM_EYES-1:0][ SET_BANK_W-1:0]               pair_pose_bank;
  logic     [      NUM_EYES-1:0][ SET_BANK_W-1:0]               pair_bind_bank;
  logic     [      NUM_EYES-1:0]                                pose_busy;
  logic     [      NUM_EYES-1:0]                                bind_busy;

  // writeback round robin
  logic     [       NUM_CTX-1:0]                                runnable;
  logic     [       NUM_CTX-1:0]                                can_issue;
  logic     [       NUM_CTX-1:0]                                be_done;
  logic     [       NUM_CTX-1:0]                                cap_ready;
  logic                                                         be_pick;
  logic     [         CTX_W-1:0]                                be_ctx;

  // writeback tile vertices
  logic                                                         tile_ready;
  be_pos_t                                                      tile_pos;
  logic                                                         next_valid;
  be_pos_t                                                      next_pos;

  // slots in flight
  logic     [      NUM_EYES-1:0][  SET_BANKS-1:0][FLIGHT_W-1:0] pose_cnt_r;
  logic     [      NUM_EYES-1:0][  SET_BANKS-1:0][FLIGHT_W-1:0] bind_cnt_r;
  logic     [       NUM_CTX-1:0][   FLIGHT_W-1:0]               ctx_cnt_r;

  // writeback captures, shared by jobs that start with no commit between them
  logic     [       NUM_CTX-1:0]                                cap_held_r;
  logic     [       NUM_CTX-1:0][  CAPTURE_W-1:0]               cap_index_r;
  logic     [       NUM_CTX-1:0]                                cap_eye_r;
  logic     [      NUM_EYES-1:0][NUM_CAPTURE-1:0][     CTX_W:0] cap_refs_r;
  logic     [      NUM_EYES-1:0]                                fresh_r;
  logic     [      NUM_EYES-1:0][  CAPTURE_W-1:0]               fresh_index_r;
  owner_t   [NUM_SLOTS_BIND-1:0]                                owner_seen_r;
  logic     [      NUM_EYES-1:0]                                owner_change;
  logic     [      NUM_EYES-1:0][NUM_CAPTURE-1:0]               cap_free;
  logic     [      NUM_EYES-1:0]                                cap_avail;
  logic     [      NUM_EYES-1:0][  CAPTURE_W-1:0]               cap_pick;
  logic                                                         cap_start;
  logic                                                         cap_eye;
  logic     [     CAPTURE_W-1:0]                                cap_index;
  logic     [    SET_BANK_W-1:0]                                be_bank;
  logic     [      NUM_EYES-1:0]                                capture_req;
  logic     [      NUM_EYES-1:0]                                capture_r;
  logic     [      NUM_EYES-1:0][  CAPTURE_W-1:0]               capture_bank_r;

  // capture slots cleared by an owner change
  logic     [NUM_SLOTS_BIND-1:0]                                owner_move;
  logic     [NUM_SLOTS_BIND-1:0][NUM_CAPTURE-1:0]               cap_clear_r;
  logic     [NUM_SLOTS_BIND-1:0][  SET_BANKS-1:0]               bank_clear;

  // Take the configuration and the slot owners through a register, so the
  // writeback pick and the capture start from flops. A register write
  // reaches the scheduler one cycle later than the other units.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_r <= '0;
      ctx_cfg_r <= '0;
      slot_owner_r <= '0;
    end else begin
      glb_r <= i_glb;
      ctx_cfg_r <= i_ctx_cfg;
      slot_owner_r <= i_slot_owner;
    end
  end

  slr_sched_rt #(
      .FRAME_START_QUADS(FRAME_START_QUADS),
      .SLICE_START_QUADS(SLICE_START_QUADS),
      .RT_BACKLOG_QUADS (RT_BACKLOG_QUADS)
  ) u_rt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_glb           (glb_r),
      .i_retire        (i_retire),
      .i_retire_valid  (i_retire_valid),
      .i_pose_bank     (i_pose_bank),
      .i_pose_pending  (i_pose_pending),
      .i_pose_busy     (pose_busy),
      .o_pose_flip     (o_pose_flip),
      .i_bind_bank     (i_bind_bank),
      .i_bind_pending  (i_bind_pending),
      .i_bind_busy     (bind_busy),
      .o_bind_flip     (o_bind_flip),
      .i_lines_consumed(i_lines_consumed),
      .i_quad_taken    (i_quad_taken),
      .o_pf_valid      (o_pf_valid),
      .i_pf_ready      (i_pf_ready),
      .o_pf            (o_pf),
      .i_pf_done       (i_pf_done),
      .i_decide        (decide),
      .i_adv           (adv),
      .i_rt_unit       (rt_unit),
      .i_rt_quads      (rt_quads),
      .i_gen           (gen && !gen_be),
      .i_gen_eye       (gen_eye),
      .i_gen_quads     (gen_quads),
      .o_rt_ok         (rt_ok),
      .o_rt_pick       (rt_pick),
      .o_rt_eye        (rt_eye),
      .o_skip          (skip),
      .o_produced      (produced),
      .o_row_y         (row_y),
      .o_pair_skip     (pair_skip),
      .o_pair_pose_bank(pair_pose_bank),
      .o_pair_bind_bank(pair_bind_bank)
  );

  slr_sched_drr u_drr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb          (glb_r),
      .i_ctx_cfg      (ctx_cfg_r),
      .i_job          (i_job),
      .i_retire       (i_retire),
      .i_retire_valid (i_retire_valid),
      .i_ctx_halted   (i_ctx_halted),
      .i_ctx_drain    (i_ctx_drain),
      .i_stage_free   (i_stage_free),
      .i_be_pass_valid(i_be_pass_valid),
      .i_be_pass_ctx  (i_be_pass_ctx),
      .i_be_done      (be_done),
      .i_cap_ready    (cap_ready),
      .i_decide       (decide),
      .i_rt_pick      (rt_pick),
      .i_gen          (gen && gen_be),
      .i_gen_ctx      (gen_ctx),
      .i_gen_quads    (gen_quads),
      .i_gen_job_end  (gen_job_end),
      .i_push         (push && s1_cover.group.be),
      .i_push_ctx     (s1_cover.group.ctx),
      .i_push_count   (s1_count),
      .o_runnable     (runnable),
      .o_can_issue    (can_issue),
      .o_be_pick      (be_pick),
      .o_be_ctx       (be_ctx)
  );

  slr_sched_walker u_walker (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_glb           (glb_r),
      .i_width_next    (i_glb.width),
      .i_job           (i_job),
      .i_adv           (adv),
      .i_rt_pick       (rt_pick),
      .i_rt_eye        (rt_eye),
      .i_row_y         (row_y),
      .i_pair_skip     (pair_skip),
      .i_pair_pose_bank(pair_pose_bank),
      .i_pair_bind_bank(pair_bind_bank),
      .i_be_pick       (be_pick),
      .i_be_ctx        (be_ctx),
      .i_be_bank       (be_bank),
      .i_runnable      (runnable),
      .i_can_issue     (can_issue),
      .i_tile_ready    (tile_ready),
      .o_tile          (tile_pos),
      .o_next_valid    (next_valid),
      .o_next          (next_pos),
      .o_decide        (decide),
      .o_rt_unit       (rt_unit),
      .o_rt_quads      (rt_quads),
      .o_gen           (gen),
      .o_gen_be        (gen_be),
      .o_gen_eye       (gen_eye),
      .o_gen_ctx       (gen_ctx),
      .o_gen_quads     (gen_quads),
      .o_gen_job_end   (gen_job_end),
      .o_be_done       (be_done),
      .o_valid         (s0_valid),
      .o_group         (s0_group),
      .o_sample        (s0_sample)
  );

  slr_sched_vtx u_vtx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job           (i_job),
      .i_s0_group      (s0_group),
      .i_s1_cover      (s1_cover),
      .i_ctx_halted    (i_ctx_halted),
      .i_ctx_drain     (i_ctx_drain),
      .i_owner_change  (owner_change),
      .i_bank_clear    (bank_clear),
      .i_runnable      (runnable),
      .i_pick          (decide && !rt_pick && be_pick),
      .i_pick_ctx      (be_ctx),
      .i_pick_bank     (be_bank),
      .i_tile          (tile_pos),
      .i_next_valid    (next_valid),
      .i_next          (next_pos),
      .i_s0_valid      (s0_valid),
      .i_s1_valid      (s1_valid),
      .i_push          (push),
      .i_push_count    (s1_count),
      .o_tile_ready    (tile_ready),
      .o_vtx_valid     (o_vtx_valid),
      .i_vtx_ready     (i_vtx_ready),
      .o_vtx           (o_vtx),
      .i_vtx_done      (i_vtx_done),
      .i_vtx_done_entry(i_vtx_done_entry),
      .i_vtx_used      (i_vtx_used),
      .i_vtx_used_entry(i_vtx_used_entry)
  );

  slr_sched_cover u_cover (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adv       (adv),
      .i_valid     (s0_valid),
      .i_group     (s0_group),
      .i_sample    (s0_sample),
      .i_pose      (i_pose),
      .i_bind      (i_bind),
      .i_slot_owner(slot_owner_r),
      .i_bank_clear(bank_clear),
      .i_ctx_cfg   (ctx_cfg_r),
      .i_ctx_halted(i_ctx_halted),
      .i_ctx_drain (i_ctx_drain),
      .o_valid     (s1_valid),
      .o_cover     (s1_cover),
      .o_count     (s1_count),
      .o_ctx_inc   (s1_ctx_inc)
  );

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

  // A bank that is not active is busy while a slot of it is in flight or
  // still in the walker and coverage stages.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      logic [SET_BANK_W-1:0] old_pose;
      logic [SET_BANK_W-1:0] old_bind;
      old_pose = SET_BANK_W'(!i_pose_bank[e]);
      old_bind = SET_BANK_W'(!i_bind_bank[e]);
      pose_busy[e] = (pose_cnt_r[e][old_pose] != '0)
                     || (s0_valid && (s0_group.eye == e[0]) && (s0_group.pose_bank == old_pose))
                     || (s1_valid && (s1_cover.group.eye == e[0])
                         && (s1_cover.group.pose_bank == old_pose));
      bind_busy[e] = (bind_cnt_r[e][old_bind] != '0)
                     || (s0_valid && (s0_group.eye == e[0]) && (s0_group.bind_bank == old_bind))
                     || (s1_valid && (s1_cover.group.eye == e[0])
                         && (s1_cover.group.bind_bank == old_bind));
    end
  end

  // A capture is free once no job holds it and no group of it is left in the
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
                         && !(s0_valid && s0_group.be && (s0_group.eye == e[0])
                              && (s0_group.pose_bank == bank))
                         && !(s1_valid && s1_cover.group.be && (s1_cover.group.eye == e[0])
                              && (s1_cover.group.pose_bank == bank));
        if (cap_free[e][k]) begin
          cap_pick[e] = CAPTURE_W'(k);
        end
      end
      cap_avail[e] = fresh_r[e] || (cap_free[e] != '0);
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      cap_ready[c] = cap_held_r[c] || cap_avail[i_job[c].eye];
    end

    cap_eye   = i_job[be_ctx].eye;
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
      capture_req[e] = cap_start && (cap_eye == e[0]) && !fresh_r[e];
    end
  end

  // Send the capture from flops. The first group of the job reaches the
  // coverage stage two cycles after the pick, so the copy is in place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= '0;
      capture_bank_r <= '0;
    end else begin
      capture_r <= capture_req;
      for (int e = 0; e < NUM_EYES; e++) begin
        if (capture_req[e]) begin
          capture_bank_r[e] <= cap_index;
        end
      end
    end
  end

  assign o_capture = capture_r;
  assign o_capture_bank = capture_bank_r;

  assign o_capture_busy = ~cap_free;

  // note a slot owner change of each eye
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      owner_change[e] = (owner_seen_r[NUM_LAYERS*e+:NUM_LAYERS]
                         != slot_owner_r[NUM_LAYERS*e+:NUM_LAYERS]);
    end
  end

  // The new owner table reaches this unit in the cycle after the write, when
  // the display banks are already cleared, so compare it against its copy to
  // clear the capture slots in that same cycle.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      owner_move[s] = (i_slot_owner[s] != slot_owner_r[s]);
      bank_clear[s] = '0;
      for (int k = 0; k < NUM_CAPTURE; k++) begin
        bank_clear[s][2+k] = cap_clear_r[s][k] || owner_move[s];
      end
    end
  end

  // A new capture copies the display banks, which already carry any clear,
  // so it starts with no slot cleared. An owner change in the cycle of the
  // copy still marks the slot, which is harmless on a cleared copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_clear_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          int s;
          s = NUM_LAYERS * e + l;
          for (int k = 0; k < NUM_CAPTURE; k++) begin
            if (capture_req[e] && (int'(cap_index) == k)) begin
              cap_clear_r[s][k] <= owner_move[s];
            end else begin
              cap_clear_r[s][k] <= cap_clear_r[s][k] || owner_move[s];
            end
          end
        end
      end
    end
  end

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

          // Take the releases first and add the new job last, because the
          // start arrives late from the writeback pick.
          refs = cap_refs_r[e][k];
          for (int c = 0; c < NUM_CTX; c++) begin
            if (cap_held_r[c] && !i_job[c].valid && (cap_eye_r[c] == e[0])
                && (int'(cap_index_r[c]) == k)) begin
              refs = refs - 1'b1;
            end
          end
          if (cap_start && (cap_eye == e[0]) && (int'(cap_index) == k)) begin
            refs = refs + 1'b1;
          end
          cap_refs_r[e][k] <= refs;
        end

        // any commit or owner change of the eye ends sharing
        if (o_pose_flip[e] || o_bind_flip[e] || owner_change[e]) begin
          fresh_r[e] <= 1'b0;
        end else if (capture_req[e]) begin
          fresh_r[e] <= 1'b1;
          fresh_index_r[e] <= cap_index;
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (!i_job[c].valid) begin
          cap_held_r[c] <= 1'b0;
        end else if (cap_start && (int'(be_ctx) == c)) begin
          cap_held_r[c]  <= 1'b1;
          cap_index_r[c] <= cap_index;
          cap_eye_r[c]   <= cap_eye;
        end
      end
      owner_seen_r <= slot_owner_r;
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
          if (push && (s1_cover.group.eye == e[0])) begin
            if (s1_cover.group.pose_bank == b[SET_BANK_W-1:0]) begin
              pose_count = pose_count + FLIGHT_W'(s1_count);
            end
            if (s1_cover.group.bind_bank == b[SET_BANK_W-1:0]) begin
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

  // Hold busy from the walker to retire. A draining context stops generating
  // in the cycle its drain is seen, so a loaded unit needs no term of its
  // own. Display groups in the walker stage take fill in the coverage stage.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (ctx_cnt_r[c] != '0) || (s1_ctx_inc[c] != '0)
                      || (s0_valid && s0_group.be && (int'(s0_group.ctx) == c));
    end
  end

`ifndef SYNTHESIS
  localparam logic [COORD_W-1:0] GROUP_STEP = COORD_W'(GROUP_WIDTH);
  localparam logic [COORD_W-1:0] ROW_STEP = COORD_W'(2);

  logic [NUM_EYES-1:0]              order_known_r;
  logic [NUM_EYES-1:0][COORD_W-1:0] order_x_r;
  logic [NUM_EYES-1:0][COORD_W-1:0] order_y_r;
  logic                             rt_first;
  logic                             rt_in_order;
  logic                             retire_pose_ok;
  logic                             retire_bind_ok;
  logic                             retire_ctx_ok;

  // expected next display group per eye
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
        order_y_r[o_slot.eye] <= o_slot.y + ROW_STEP;
      end else begin
        order_x_r[o_slot.eye] <= o_slot.x + GROUP_STEP;
        order_y_r[o_slot.eye] <= o_slot.y;
      end
    end
  end

  assign retire_pose_ok = (pose_cnt_r[i_retire.eye][i_retire.pose_bank] != '0)
                          || (push && (s1_cover.group.eye == i_retire.eye)
                              && (s1_cover.group.pose_bank == i_retire.pose_bank));
  assign retire_bind_ok = (bind_cnt_r[i_retire.eye][i_retire.bind_bank] != '0)
                          || (push && (s1_cover.group.eye == i_retire.eye)
                              && (s1_cover.group.bind_bank == i_retire.bind_bank));
  assign retire_ctx_ok = !slot_counts_busy(
      i_retire
  ) || (ctx_cnt_r[i_retire.ctx] != '0) || (push && (s1_ctx_inc[i_retire.ctx] != '0));

  a_rt_raster_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rt_first |-> rt_in_order);
  a_pose_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_pose_ok);
  a_bind_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_bind_ok);
  a_ctx_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_ctx_ok);
`endif

endmodule
