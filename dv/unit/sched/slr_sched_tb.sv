// Slice scheduler testbench

module slr_sched_tb
  import slr_pkg::*;
#(
    parameter int FRAME_START_QUADS = 0,
    parameter int SLICE_START_QUADS = 96,
    parameter int RT_BACKLOG_QUADS  = 1536
);

  // panel size, set from +width and +height
  int WIDTH = 64;
  int HEIGHT = 32;
  localparam int WATCHDOG = 400000;
  localparam int BE_CREDITS = 64;
  // a group takes at most four layers of three quads and two planes
  localparam int CREDIT_LIMIT = BE_CREDITS - NUM_LAYERS * GROUP_QUADS * 2;
  localparam int TOTAL_WATCHDOG = 2000000;

  typedef struct {
    slot_t  slot;
    longint due;
  } flight_t;

  typedef struct {
    int dx;
    int dy;
  } dst_group_t;

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  glb_cfg_t                             glb;
  ctx_cfg_t  [       NUM_CTX-1:0]       ctx_cfg;
  pose_set_t                            pose;
  logic      [      NUM_EYES-1:0]       pose_bank;
  logic      [      NUM_EYES-1:0]       pose_pending;
  logic      [      NUM_EYES-1:0]       pose_flip;
  bind_set_t                            bind_cfg;
  logic      [      NUM_EYES-1:0]       bind_bank;
  logic      [      NUM_EYES-1:0]       bind_pending;
  logic      [      NUM_EYES-1:0]       bind_flip;
  owner_t    [NUM_SLOTS_BIND-1:0]       slot_owner;
  logic      [      NUM_EYES-1:0][15:0] lines_consumed;
  logic                                 pf_valid;
  logic                                 pf_ready;
  pf_req_t                              pf_req;
  logic      [      NUM_EYES-1:0]       pf_done;
  logic                                 slot_valid;
  logic                                 slot_ready;
  slot_t                                slot;
  logic                                 retire_valid;
  slot_t                                retire;
  job_t      [       NUM_CTX-1:0]       job;
  logic      [       NUM_CTX-1:0]       ctx_drain;
  logic      [       NUM_CTX-1:0]       ctx_halted;
  logic      [       NUM_CTX-1:0]       ctx_busy;
  logic      [      NUM_EYES-1:0]       quad_taken;
  logic      [      NUM_EYES-1:0]       capture;
  logic      [      NUM_EYES-1:0][CAPTURE_W-1:0] capture_bank;
  logic                                 be_pass_valid;
  logic      [         CTX_W-1:0]       be_pass_ctx;
  logic                                 vtx_valid;
  logic                                 vtx_ready;
  vtx_req_t                             vtx_req;
  logic                                 vtx_done;
  logic      [   VTX_ENTRY_W-1:0]       vtx_done_entry;
  logic                                 vtx_used;
  logic      [   VTX_ENTRY_W-1:0]       vtx_used_entry;

  always #1 clk = ~clk;

  // Stand in for the mesh stage's tile entries: a request is answered after
  // 1 to 5 cycles, or 60 for about one tile in 16, every writeback slot must
  // find its tile in a fetched entry when it is issued, and its entry is
  // handed back as it is taken. The delay follows the tile, so that runs
  // that replay the same stimulus see the same timing.
  bit        vtx_live[NUM_VTX_TILES];
  bit        vtx_fetched[NUM_VTX_TILES];
  vtx_tile_t vtx_tile[NUM_VTX_TILES];
  bit        vtx_busy = 1'b0;
  int        vtx_entry;
  int        vtx_wait;
  int        vtx_fetches = 0;
  int        vtx_slots = 0;
  int        vtx_errors = 0;

  always @(posedge clk) begin
    vtx_done <= 1'b0;
    vtx_used <= 1'b0;
    if (!rst_n) begin
      vtx_ready <= 1'b0;
      vtx_busy = 1'b0;
      for (int k = 0; k < NUM_VTX_TILES; k++) begin
        vtx_live[k] = 1'b0;
        vtx_fetched[k] = 1'b0;
      end
    end else begin
      if (vtx_busy) begin
        if (vtx_wait == 0) begin
          vtx_done <= 1'b1;
          vtx_done_entry <= VTX_ENTRY_W'(vtx_entry);
          vtx_fetched[vtx_entry] = 1'b1;
          vtx_busy = 1'b0;
        end else begin
          vtx_wait--;
        end
      end
      if (vtx_valid && vtx_ready) begin
        vtx_busy = 1'b1;
        vtx_entry = int'(vtx_req.entry);
        begin
          int key;
          key = int'(vtx_req.tile.tile_x) + 3 * int'(vtx_req.tile.tile_y) + int'(vtx_req.tile.ctx);
          vtx_wait = (key % 16 == 15) ? 60 : 1 + key % 5;
        end
        vtx_live[vtx_entry] = 1'b1;
        vtx_fetched[vtx_entry] = 1'b0;
        vtx_tile[vtx_entry] = vtx_req.tile;
        vtx_fetches++;
        for (int k = 0; k < NUM_VTX_TILES; k++) begin
          if ((k != vtx_entry) && vtx_live[k] && (vtx_tile[k] == vtx_req.tile)) begin
            vtx_errors++;
            $display("ERROR: tile entries %0d and %0d both hold one tile", k, vtx_entry);
          end
        end
      end
      vtx_ready <= !vtx_busy && !(vtx_valid && vtx_ready);
      if (slot_valid && slot_ready && slot.be) begin
        int hit;
        hit = -1;
        for (int k = 0; k < NUM_VTX_TILES; k++) begin
          if (vtx_live[k] && vtx_fetched[k] && (vtx_tile[k].eye == slot.eye)
              && (vtx_tile[k].bind_bank == slot.bind_bank) && (vtx_tile[k].ctx == slot.ctx)
              && (vtx_tile[k].scale == slot.scale)
              && (vtx_tile[k].tile_x == slot.x[COORD_W-1:4])
              && (vtx_tile[k].tile_y == slot.y[COORD_W-1:4])) begin
            hit = k;
          end
        end
        vtx_slots++;
        if (hit < 0) begin
          vtx_errors++;
          if (vtx_errors < 5) begin
            $display("ERROR: writeback slot (%0d,%0d) of context %0d issued before its tile was fetched",
                     slot.x, slot.y, slot.ctx);
          end
        end else begin
          vtx_used <= 1'b1;
          vtx_used_entry <= VTX_ENTRY_W'(hit);
        end
      end
    end
  end

  // Stand in for the writeback staging queues: the entries of a group's live
  // quads are freed as its last slot retires, except that the frees of stage_held_ctx are kept
  // back and given at once when the hold ends. With stage_delay set, every
  // free comes that many cycles after the retire, as a write round trip would.
  typedef struct {
    longint due;
    int     ctx;
    int     quads;
  } stage_late_t;

  logic [NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] stage_free;
  int stage_held_ctx = -1;
  int stage_delay = 0;
  int stage_owed[NUM_CTX];
  int stage_kept[NUM_CTX];
  int stage_peak[NUM_CTX];
  int stage_errors = 0;
  stage_late_t stage_late_q[$];
  bit count_stage_limited = 1'b0;
  int stage_limited_cycles = 0;

  always @(posedge clk) begin
    stage_free <= '0;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        stage_owed[c] = 0;
        stage_kept[c] = 0;
        stage_peak[c] = 0;
      end
    end else begin
      int freed[NUM_CTX];
      for (int c = 0; c < NUM_CTX; c++) begin
        freed[c] = 0;
      end
      if (slot_valid && slot_ready && slot.be && slot.first) begin
        stage_owed[slot.ctx] += $countones(slot.live_quads);
        if (stage_owed[slot.ctx] > stage_peak[slot.ctx]) begin
          stage_peak[slot.ctx] = stage_owed[slot.ctx];
        end
        if (stage_owed[slot.ctx] > WB_STAGE_QUADS) begin
          stage_errors++;
          if (stage_errors < 5) begin
            $display("ERROR: context %0d has %0d quads without a free staging entry", slot.ctx,
                     stage_owed[slot.ctx]);
          end
        end
      end
      if (retire_valid && retire.be && retire.last) begin
        if (int'(retire.ctx) == stage_held_ctx) begin
          stage_kept[retire.ctx] += $countones(retire.live_quads);
        end else if (stage_delay > 0) begin
          stage_late_q.push_back('{cyc + stage_delay, int'(retire.ctx),
                                   $countones(retire.live_quads)});
        end else begin
          freed[retire.ctx] += $countones(retire.live_quads);
        end
      end
      while (stage_late_q.size() != 0 && stage_late_q[0].due <= cyc) begin
        freed[stage_late_q[0].ctx] += stage_late_q[0].quads;
        void'(stage_late_q.pop_front());
      end

      // count cycles in which a writeback context has no room for a group
      if (count_stage_limited) begin
        for (int c = 5; c < NUM_CTX; c++) begin
          if (stage_owed[c] > WB_STAGE_QUADS - GROUP_QUADS) begin
            stage_limited_cycles++;
            break;
          end
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (c != stage_held_ctx && stage_kept[c] != 0) begin
          freed[c] += stage_kept[c];
          stage_kept[c] = 0;
        end
        stage_owed[c] -= freed[c];
        stage_free[c] <= WB_STAGE_FREE_W'(freed[c]);
      end
    end
  end

  slr_sched #(
      .FRAME_START_QUADS(FRAME_START_QUADS),
      .SLICE_START_QUADS(SLICE_START_QUADS),
      .RT_BACKLOG_QUADS (RT_BACKLOG_QUADS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_glb           (glb),
      .i_ctx_cfg       (ctx_cfg),
      .i_pose          (pose),
      .i_pose_bank     (pose_bank),
      .i_pose_pending  (pose_pending),
      .o_pose_flip     (pose_flip),
      .i_bind          (bind_cfg),
      .i_bind_bank     (bind_bank),
      .i_bind_pending  (bind_pending),
      .o_bind_flip     (bind_flip),
      .o_capture       (capture),
      .o_capture_bank  (capture_bank),
      .o_capture_busy  (),
      .i_slot_owner    (slot_owner),
      .i_lines_consumed(lines_consumed),
      .i_quad_taken    (quad_taken),
      .o_pf_valid      (pf_valid),
      .i_pf_ready      (pf_ready),
      .o_pf            (pf_req),
      .i_pf_done       (pf_done),
      .o_vtx_valid     (vtx_valid),
      .i_vtx_ready     (vtx_ready),
      .o_vtx           (vtx_req),
      .i_vtx_done      (vtx_done),
      .i_vtx_done_entry(vtx_done_entry),
      .i_vtx_used      (vtx_used),
      .i_vtx_used_entry(vtx_used_entry),
      .o_slot_valid    (slot_valid),
      .i_slot_ready    (slot_ready),
      .o_slot          (slot),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .i_job           (job),
      .i_ctx_drain     (ctx_drain),
      .i_ctx_halted    (ctx_halted),
      .i_stage_free    (stage_free),
      .i_be_pass_valid (be_pass_valid),
      .i_be_pass_ctx   (be_pass_ctx),
      .o_ctx_busy      (ctx_busy)
  );

  // test control
  string                                      test_name;
  int                                         errors;
  string                                      target_misses[$];
  longint                                     cyc;
  int unsigned                                rng;
  bit                                         models_on;
  int                                         ready_pct;
  int                                         retire_max;
  int                                         consume_pct;
  bit                                         consume_auto;
  bit                                         be_on;
  longint                                     retire_hold_until;
  longint                                     taken_hold_until;
  bit                                         job_fixed;
  int                                         total_cycles = 0;
  longint                                     drain_changed_at  [ NUM_CTX];
  bit                                         idle_seen         [ NUM_CTX];
  longint                                     group_seen_at      [       8];
  int                                         group_seen_index;
  int                                         held_ctx;
  int                                         peak_held;
  int                                         retire_pct;
  int                                         issued_slots      [ NUM_CTX];
  bit                                         count_limited = 1'b0;
  int                                         pass_cost         [ NUM_CTX];
  int                                         retire_late       [ NUM_CTX];
  int                                         passes_taken      [ NUM_CTX];
  int                                         pass_q            [       $];
  int                                         limited_cycles;

  // pose and binding shadow registers, copied on a flip
  pose_t       [NUM_EYES-1:0][NUM_LAYERS-1:0] pose_shadow;
  bind_t       [NUM_EYES-1:0][NUM_LAYERS-1:0] bind_shadow;
  longint                                     pose_raise_at     [NUM_EYES];
  longint                                     bind_raise_at     [NUM_EYES];

  // observations
  flight_t                                    flight_q          [       $];
  int                                         pf_wait           [NUM_EYES];
  bit                                         pf_busy           [NUM_EYES];
  int                                         completed_lines   [NUM_EYES];
  int                                         produced_lines    [NUM_EYES];
  int                                         frames_done       [NUM_EYES];
  int                                         slices_seen       [NUM_EYES];
  int                                         rt_next_x         [NUM_EYES];
  int                                         rt_next_y         [NUM_EYES];
  bit                                         exp_pose_bank     [NUM_EYES];
  bit                                         exp_bind_bank     [NUM_EYES];
  int                                         pose_switch_slice [NUM_EYES];
  int                                         bind_switch_frame [NUM_EYES];
  bit                                         learn_pose        [NUM_EYES];
  bit                                         learn_bind        [NUM_EYES];
  int                                         learned_slice     [NUM_EYES];
  int                                         learned_frame     [NUM_EYES];
  int                                         pose_flips        [NUM_EYES];
  int                                         bind_flips        [NUM_EYES];
  longint                                     pose_flip_at      [NUM_EYES];
  longint                                     bind_flip_at      [NUM_EYES];
  longint                                     first_pose_flip_at[NUM_EYES];
  bit                                         launch_due;
  bit                                         launch_eye;
  bit                                         launch_bank;
  int                                         flight_pose       [NUM_EYES] [SET_BANKS];
  int                                         flight_bind       [NUM_EYES] [SET_BANKS];

  // writeback captures: when each was taken, and the bank and start of each job
  longint                                     capture_at        [NUM_EYES] [NUM_CAPTURE];
  longint                                     eye_flip_at       [NUM_EYES];
  longint                                     job_flip_seen     [ NUM_CTX];
  int                                         job_bank          [ NUM_CTX];
  longint                                     job_seen_at       [ NUM_CTX];
  int                                         captures_taken;
  bit                                         skip_check_on;
  bit                                         rt_jobs;
  int                                         skipped_pairs;
  int                                         next_group_skip;
  int                                         taken_owed        [NUM_EYES];
  bit                                         panel_on;
  int                                         panel_period;
  longint                                     panel_next;
  int                                         captures_shared;
  int                                         flight_be         [ NUM_CTX];
  int                                         flight_counted    [ NUM_CTX];
  slot_t                                      exp_q             [       $];
  bit                                         in_group;
  bit                                         last_rt;
  bit                                         last_eye;
  logic        [   CTX_W-1:0]                 last_ctx;
  int                                         groups_checked;
  int                                         slots_checked;
  int                                         order_checks;
  int                                         seen_yuv;
  int                                         seen_rt_fill;
  int                                         seen_be_fill;
  int                                         seen_rt_bg;
  int                                         seen_be_bg;
  int                                         seen_partial;
  int                                         seen_mesh;
  int                                         rt_backlog        [NUM_EYES];
  int                                         pair_pace_checks;
  int                                         slice_pace_checks;
  int                                         seen_cut;
  int                                         seen_switch;
  int                                         busy_cycles;
  int                                         valid_cycles;
  int                                         frame_wait_cycles;
  int                                         skip_wait_cycles;

  // best-effort jobs
  bit                                         job_live          [ NUM_CTX];
  bit                                         job_issued_all    [ NUM_CTX];
  int                                         job_gap           [ NUM_CTX];
  int                                         jobs_done         [ NUM_CTX];
  dst_group_t                                  be_groups          [ NUM_CTX] [$];
  int                                         be_groups_total    [ NUM_CTX];

  // xorshift stimulus, reseeded for each pass so passes replay exactly
  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned urange(int unsigned lo, int unsigned hi);
    return lo + (next_rand(rng) % (hi - lo + 1));
  endfunction

  // check one expectation
  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s", cyc, what);
      end
    end
  endtask

  // A missed target is reported under its tag and is no error, so that a known-failure
  // entry can excuse that miss and no other failure of the test.
  task automatic target_miss(bit cond, string tag, string what);
    if (!cond) begin
      $display("MISS %s: cycle %0d: %s", tag, cyc, what);
      slr_tb_miss_pkg::add_tag(target_misses, tag);
    end
  endtask

  // coverage model written from the layer rule
  function automatic bit covers(int eye, int pbank, int bbank, int layer, int px, int py);
    owner_t own;
    bind_t  b;
    pose_t  p;
    own = slot_owner[NUM_LAYERS*eye+layer];
    b   = bind_cfg[eye][bbank][layer];
    p   = pose[eye][pbank][layer];
    return own.valid && b.enable && (px >= int'(p.x0)) && (px < int'(p.x1))
           && (py >= int'(p.y0)) && (py < int'(p.y1));
  endfunction

  // expected slots of one group, from the layer rule and the slot order of a group
  task automatic expect_group(bit be, int eye, int x, int y, int scale, int ctx, int tag,
                              int pbank, int bbank, bit sof, bit eol, bit eof);
    slot_t s;
    slot_t list[$];
    logic [GROUP_QUADS-1:0] live;
    logic [GROUP_PIX-1:0] in_output;
    int wd;
    int hd;
    int tile_end;
    wd = be ? (WIDTH >> scale) : WIDTH;
    hd = be ? (HEIGHT >> scale) : HEIGHT;
    tile_end = be ? (x / 16) * 16 + 16 : WIDTH;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      live[q] = (x + 2 * q < wd) && (x + 2 * q < tile_end) && (y < hd);
      for (int p = 0; p < NUM_PIX; p++) begin
        int px;
        int py;
        px = x + 2 * q + p % 2;
        py = y + p / 2;
        in_output[NUM_PIX*q+p] = live[q] && (px < wd) && (py < hd);
      end
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [GROUP_PIX-1:0] mask;
      owner_t own;
      bind_t b;
      int planes;
      bit fill;
      own = slot_owner[NUM_LAYERS*eye+l];
      b   = bind_cfg[eye][bbank][l];
      for (int i = 0; i < GROUP_PIX; i++) begin
        int px;
        int py;
        px = x + 2 * (i / NUM_PIX) + i % 2;
        py = y + (i % NUM_PIX) / 2;
        if (be) begin
          px = ((2 * px + 1) << scale) >> 1;
          py = ((2 * py + 1) << scale) >> 1;
        end
        mask[i] = in_output[i] && covers(eye, pbank, bbank, l, px, py);
      end
      planes = (b.fmt == FMT_YUV420) ? 2 : 1;
      fill = ctx_halted[own.ctx] || ctx_drain[own.ctx] || (be && b.protect && !ctx_cfg[ctx].secure);
      s = '0;
      s.be = be;
      s.eye = eye[0];
      s.x = COORD_W'(x);
      s.y = COORD_W'(y);
      s.layer = 2'(l);
      s.ctx = be ? CTX_W'(ctx) : own.ctx;
      s.owner = own.ctx;
      s.fill = fill;
      if (b.mesh_mode) begin
        // one quad slot per covered quad, luma then chroma
        for (int q = 0; q < GROUP_QUADS; q++) begin
          logic [GROUP_PIX-1:0] quad_mask;
          quad_mask = mask & (GROUP_PIX'(4'hF) << (NUM_PIX * q));
          if (quad_mask != 0) begin
            for (int plane = 0; plane < planes; plane++) begin
              s.group = 1'b0;
              s.quad = 2'(q);
              s.plane = plane[0];
              s.mask = quad_mask;
              list.push_back(s);
            end
          end
        end
      end else if (mask != 0) begin
        for (int plane = 0; plane < planes; plane++) begin
          s.group = 1'b1;
          s.quad = '0;
          s.plane = plane[0];
          s.mask = mask;
          list.push_back(s);
        end
      end
    end
    if (list.size() == 0) begin
      s = '0;
      s.be = be;
      s.eye = eye[0];
      s.x = COORD_W'(x);
      s.y = COORD_W'(y);
      s.bg = 1'b1;
      s.group = 1'b1;
      s.mask = in_output;
      s.ctx = be ? CTX_W'(ctx) : '0;
      list.push_back(s);
    end
    foreach (list[k]) begin
      list[k].live_quads = live;
      list[k].scale = 2'(scale);
      list[k].tag = be ? TAG_W'(tag) : '0;
      list[k].pose_bank = SET_BANK_W'(pbank);
      list[k].bind_bank = SET_BANK_W'(bbank);
      list[k].sof = sof;
      list[k].eol = eol;
      list[k].eof = eof;
      list[k].first = (k == 0);
      list[k].last = (k == list.size() - 1);
      list[k].skip = (k == 0) ? SKIP_W'(next_group_skip) : '0;
      exp_q.push_back(list[k]);
    end
    next_group_skip = 0;
  endtask

  // Walk a job tile by tile. Each 16 x 16 tile holds three groups per row
  // pair at tile columns 0, 6 and 12, and a group with no quad inside both
  // the tile and the image is left out.
  task automatic plan_job(int c, int scale);
    int wd;
    int hd;
    wd = WIDTH >> scale;
    hd = HEIGHT >> scale;
    be_groups[c].delete();
    for (int ty = 0; ty < (hd + 15) / 16; ty++) begin
      for (int tx = 0; tx < (wd + 15) / 16; tx++) begin
        for (int row = 0; row < 8; row++) begin
          for (int gx = 0; gx < 3; gx++) begin
            dst_group_t q;
            q.dx = tx * 16 + gx * GROUP_WIDTH;
            q.dy = ty * 16 + row * 2;
            if ((q.dx < wd) && (q.dy < hd)) begin
              be_groups[c].push_back(q);
            end
          end
        end
      end
    end
    be_groups_total[c] = be_groups[c].size();
  endtask

  function automatic string slot_str(slot_t s);
    return $sformatf(
        "be%0d eye%0d (%0d,%0d) L%0d P%0d g%0d q%0d live%b bg%0d fill%0d m%h ctx%0d own%0d sc%0d tag%0h f%0d l%0d pb%0d bb%0d sof%0d eol%0d eof%0d skip%0d",
        s.be,
        s.eye,
        s.x,
        s.y,
        s.layer,
        s.plane,
        s.group,
        s.quad,
        s.live_quads,
        s.bg,
        s.fill,
        s.mask,
        s.ctx,
        s.owner,
        s.scale,
        s.tag,
        s.first,
        s.last,
        s.pose_bank,
        s.bind_bank,
        s.sof,
        s.eol,
        s.eof,
        s.skip
    );
  endfunction

  function automatic int lead_of(int e);
    return produced_lines[e] - int'(lines_consumed[e]);
  endfunction

  // The scheduler works on a registered copy of the global page.
  glb_cfg_t glb_seen;

  always @(posedge clk) begin
    glb_seen <= glb;
  end

  function automatic bit due_of(int e);
    return (lead_of(e) < int'(glb_seen.lead_target)) && (lead_of(e) + 2 <= LINE_FIFO_LINES);
  endfunction

  // Lateness model of the skip rule, from the walker's quads, the quads the
  // output has taken and the line ends. The scheduler samples these terms
  // five cycles before it decides, so a decision is checked against the
  // model's verdicts over a window around that point.
  localparam int EST_HIST = 16;
  localparam longint TIME_LIMIT = 65535;
  bit     est_late_hist   [NUM_EYES][EST_HIST];
  bit     est_start_hist  [NUM_EYES][EST_HIST];
  longint est_produced    [NUM_EYES];
  int     est_row         [NUM_EYES];
  longint est_frame_base  [NUM_EYES];
  longint est_untaken     [NUM_EYES];
  longint est_last_end    [NUM_EYES];
  longint est_line_time   [NUM_EYES];
  int     est_ends        [NUM_EYES];
  longint est_last_decide [NUM_EYES];
  longint est_last_skip   [NUM_EYES];
  int     est_prev_skips  [NUM_EYES];
  logic [15:0] est_consumed_prev [NUM_EYES];
  int     est_skips;
  int     est_skips_ahead;
  int     est_grant_checks;

  // leads of the granted eye and the other one at each grant
  typedef struct {
    int lead[2];
    bit due[2];
  } grant_rec_t;
  grant_rec_t grant_q[NUM_EYES][$];

  function automatic bit est_late(int e);
    longint lead;
    longint since;
    longint cost;
    longint room;
    lead  = est_produced[e] - longint'(lines_consumed[e]);
    since = cyc - est_last_end[e] - 1;
    since = (since > TIME_LIMIT) ? TIME_LIMIT : since;
    since = (since > est_line_time[e]) ? est_line_time[e] : since;
    if (lead <= 0) begin
      return 1'b1;
    end
    lead = (lead > 31) ? 31 : lead;
    cost = 2 * est_untaken[e] + 128;
    room = lead * est_line_time[e] - since;
    return cost > room;
  endfunction

  function automatic bit est_window(int e, bit want);
    for (int k = 3; k <= 8; k++) begin
      if (est_late_hist[e][(cyc-k)%EST_HIST] == want) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        est_produced[e] = 0;
        est_row[e] = 0;
        est_frame_base[e] = 0;
        est_untaken[e] = 0;
        est_last_end[e] = -1;
        est_line_time[e] = TIME_LIMIT;
        est_ends[e] = 0;
        est_last_decide[e] = -100;
        est_last_skip[e] = -100;
        est_prev_skips[e] = 0;
        est_consumed_prev[e] = '0;
        est_late_hist[e] = '{default: 0};
        est_start_hist[e] = '{default: 0};
      end
      est_skips = 0;
      est_skips_ahead = 0;
      est_grant_checks = 0;
      grant_q[0].delete();
      grant_q[1].delete();
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        bit skip_now;
        bit grant_now;
        bit may_skip;
        est_late_hist[e][cyc%EST_HIST] = est_late(e);
        est_start_hist[e][cyc%EST_HIST] = $signed(lines_consumed[e] - 16'(est_frame_base[e])) > 0;
        skip_now = u_dut.u_rt.skip[e];
        grant_now = u_dut.u_rt.grant[e];
        may_skip = glb_seen.engine_en && glb_seen.eye_en[e] && (est_row[e] % SLICE_LINES != 0)
                   && (est_row[e] + 2 < HEIGHT) && est_start_hist[e][cyc%EST_HIST];

        // judge the decision of this cycle
        if (skip_now) begin
          est_skips++;
          if (est_produced[e] > longint'(lines_consumed[e])) begin
            est_skips_ahead++;
          end
          produced_lines[e] += 2;
          completed_lines[e] += 2;
          check(may_skip, $sformatf("eye %0d skipped row pair %0d, which may not be skipped", e,
                                    est_row[e]));
          check(est_window(e, 1'b1) || (est_produced[e] <= longint'(lines_consumed[e])), $sformatf(
                "eye %0d skipped row pair %0d that the estimate finds in time", e, est_row[e]));
          check(est_prev_skips[e] < 7, "more than seven row pairs skipped at once");
        end
        if (grant_now && may_skip && (cyc - est_last_decide[e] > 6)) begin
          est_grant_checks++;
          check(est_window(e, 1'b0) && (est_produced[e] > longint'(lines_consumed[e])), $sformatf(
                "eye %0d issued row pair %0d that the estimate finds late", e, est_row[e]));
        end

        if (grant_now) begin
          grant_rec_t g;
          for (int k = 0; k < 2; k++) begin
            int eye;
            eye = (k == 0) ? e : 1 - e;
            g.lead[k] = int'(est_produced[eye] - longint'(lines_consumed[eye]));
            g.due[k] = (g.lead[k] < int'(glb_seen.lead_target)) && (g.lead[k] + 2 <= LINE_FIFO_LINES);
            // the other eye waits while it skips and for five cycles after
            if ((k == 1) && (u_dut.u_rt.skip[eye] || (est_last_skip[eye] >= cyc - 5))) begin
              g.due[k] = 1'b0;
            end
          end
          grant_q[e].push_back(g);
        end

        // follow the eye's rows, quads and line ends
        if (skip_now || grant_now) begin
          est_last_decide[e] = cyc;
          est_produced[e] += 2;
          if (grant_now && (est_row[e] + 2 >= HEIGHT)) begin
            est_frame_base[e] = est_produced[e];
          end
          est_row[e] = (est_row[e] + 2 >= HEIGHT) ? 0 : est_row[e] + 2;
          est_prev_skips[e] = skip_now ? est_prev_skips[e] + 1 : 0;
          if (skip_now) begin
            est_last_skip[e] = cyc;
          end
        end
        if (u_dut.gen && !u_dut.gen_be && (u_dut.gen_eye == e[0])) begin
          est_untaken[e] += longint'(u_dut.gen_quads);
        end
        if (quad_taken[e]) begin
          est_untaken[e]--;
        end
        if (lines_consumed[e] != est_consumed_prev[e]) begin
          if (est_ends[e] > 0) begin
            est_line_time[e] = cyc - est_last_end[e];
            est_line_time[e] = (est_line_time[e] > TIME_LIMIT) ? TIME_LIMIT : est_line_time[e];
          end
          est_ends[e]++;
          est_last_end[e] = cyc;
          est_consumed_prev[e] = lines_consumed[e];
        end
      end
    end
  end

  // The scheduler counts a group's quads from its walker stage, up to seven
  // groups before they show here, so an eye near a pacing limit may be held.
  localparam int PIPE_QUADS = 7 * GROUP_QUADS;

  function automatic bit pace_may_hold(int e);
    return (rt_backlog[e] + PIPE_QUADS + WIDTH / 2 > RT_BACKLOG_QUADS)
           || ((rt_next_y[e] % SLICE_LINES == 0) && (rt_backlog[e] + PIPE_QUADS > SLICE_START_QUADS))
           || ((rt_next_y[e] == 0) && (rt_backlog[e] + PIPE_QUADS > FRAME_START_QUADS));
  endfunction

  // check every issued slot against the walker model
  always @(posedge clk) begin
    if (rst_n && models_on && slot_valid && slot_ready) begin
      if (!in_group) begin
        check(slot.first, "group does not start with a first slot");
        exp_q.delete();
        if (!slot.be) begin
          int e;
          e = slot.eye;
          if (rt_next_x[e] != 0) begin
            check(last_rt && (last_eye == e[0]), "row pair interrupted by another stream");
          end else begin
            // Row pairs skipped since the last one are neither a frame's first
            // nor its last nor a slice's first, and the first slot counts them.
            // The lines were counted at the skip, where the estimate judges it.
            while ((int'(slot.y) > rt_next_y[e]) && (slot.x == '0)) begin
              check((rt_next_y[e] % SLICE_LINES != 0) && (rt_next_y[e] + 2 < HEIGHT), $sformatf(
                    "eye %0d skipped row pair %0d at a frame edge or slice start", e,
                    rt_next_y[e]));
              rt_next_y[e] += 2;
              skipped_pairs++;
              next_group_skip++;
            end
            // Leads are taken as the scheduler saw them at the grant, because
            // a skip can follow the grant before the first slot shows here.
            if (grant_q[e].size() == 0) begin
              check(0, $sformatf("eye %0d row pair %0d issued without a grant", e, rt_next_y[e]));
            end else begin
              grant_rec_t g;
              g = grant_q[e].pop_front();
              if (skip_check_on && (rt_next_y[e] % SLICE_LINES != 0) && (rt_next_y[e] + 2 < HEIGHT)) begin
                check(g.lead[0] >= -1, $sformatf("eye %0d issued row pair %0d at lead %0d", e,
                                                 rt_next_y[e], g.lead[0]));
              end
              check(g.lead[0] + 2 <= LINE_FIFO_LINES, "line FIFO room exceeded");
              // slack rule at each row pair start
              if (test_name == "slack") begin
                int o;
                o = 1 - e;
                order_checks++;
                check(g.due[0], $sformatf("eye %0d issued with lead %0d, target %0d", e, g.lead[0],
                                          glb_seen.lead_target));
                if (g.due[1] && glb_seen.eye_en[o] && !pace_may_hold(o)) begin
                  check(g.lead[0] <= g.lead[1], $sformatf(
                        "eye %0d lead %0d went before eye %0d lead %0d", e, g.lead[0], o, g.lead[1]));
                end
              end
            end
            // pacing of every row pair and of each slice's first
            check(rt_backlog[e] + WIDTH / 2 <= RT_BACKLOG_QUADS, $sformatf(
                  "eye %0d started row pair %0d with %0d quads unretired", e, rt_next_y[e],
                  rt_backlog[e]));
            pair_pace_checks++;
            if (rt_next_y[e] % SLICE_LINES == 0) begin
              check(rt_backlog[e] <= SLICE_START_QUADS, $sformatf(
                    "eye %0d started slice at row %0d with %0d quads unretired", e, rt_next_y[e],
                    rt_backlog[e]));
              slice_pace_checks++;
            end
            if (rt_next_y[e] == 0) begin
              check(rt_backlog[e] <= FRAME_START_QUADS, $sformatf(
                    "eye %0d started a frame with %0d quads unretired", e, rt_backlog[e]));
            end
            produced_lines[e] += 2;
            if (rt_next_y[e] % SLICE_LINES == 0) begin
              // strict up to the expected switch, then follow later commits
              if (learn_pose[e] || (slices_seen[e] > pose_switch_slice[e])) begin
                if ((slot.pose_bank != exp_pose_bank[e]) && (learned_slice[e] < 0)) begin
                  learned_slice[e] = slices_seen[e];
                end
                exp_pose_bank[e] = slot.pose_bank;
              end else begin
                exp_pose_bank[e] = (slices_seen[e] >= pose_switch_slice[e]);
              end
              slices_seen[e]++;
            end
            if (rt_next_y[e] == 0) begin
              if (learn_bind[e] || (frames_done[e] > bind_switch_frame[e])) begin
                if ((slot.bind_bank != exp_bind_bank[e]) && (learned_frame[e] < 0)) begin
                  learned_frame[e] = frames_done[e];
                end
                exp_bind_bank[e] = slot.bind_bank;
              end else begin
                exp_bind_bank[e] = (frames_done[e] >= bind_switch_frame[e]);
              end
            end
          end
          expect_group(0, e, rt_next_x[e], rt_next_y[e], 0, 0, 0, exp_pose_bank[e],
                       exp_bind_bank[e], (rt_next_x[e] == 0) && (rt_next_y[e] == 0),
                       rt_next_x[e] + GROUP_WIDTH >= WIDTH,
                       (rt_next_x[e] + GROUP_WIDTH >= WIDTH) && (rt_next_y[e] == HEIGHT - 2));
          rt_next_x[e] += GROUP_WIDTH;
          if (rt_next_x[e] >= WIDTH) begin
            rt_next_x[e] = 0;
            rt_next_y[e] += 2;
            completed_lines[e] += 2;
            if (rt_next_y[e] == HEIGHT) begin
              rt_next_y[e] = 0;
              frames_done[e]++;
            end
          end
          rt_backlog[e] += $countones(slot.live_quads);
          last_rt  = 1'b1;
          last_eye = e[0];
        end else begin
          int c;
          c = slot.ctx;
          check(job_live[c] && (be_groups[c].size() != 0), $sformatf(
                "best-effort group of context %0d without work", c));
          if (job_live[c] && (be_groups[c].size() != 0)) begin
            dst_group_t q;
            q = be_groups[c].pop_front();
            if ((q.dx % 16 != 0) || (q.dy % 16 != 0)) begin
              seen_switch += int'(last_rt || (last_ctx != c[CTX_W-1:0]));
            end
            // A job keeps the capture bank of its first group. A capture taken before
            // the job arrived is shared, which is right only with no commit between.
            if (be_groups[c].size() + 1 == be_groups_total[c]) begin
              int e;
              int k;
              e = job[c].eye;
              k = int'(slot.pose_bank) - 2;
              job_bank[c] = slot.pose_bank;
              check((k >= 0) && (slot.bind_bank == slot.pose_bank), $sformatf(
                    "job of context %0d starts on banks %0d and %0d", c, slot.pose_bank,
                    slot.bind_bank));
              if (k >= 0) begin
                check(capture_at[e][k] >= 0, "job starts on a capture never taken");
                if (capture_at[e][k] < job_seen_at[c]) begin
                  captures_shared++;
                  check(job_flip_seen[c] < capture_at[e][k], $sformatf(
                        "context %0d shares capture %0d of eye %0d taken at %0d across a commit at %0d",
                        c, k, e, capture_at[e][k], job_flip_seen[c]));
                end
              end
            end
            check(slot.pose_bank == job_bank[c] && slot.bind_bank == job_bank[c], $sformatf(
                  "context %0d group on banks %0d and %0d, job started on %0d", c, slot.pose_bank,
                  slot.bind_bank, job_bank[c]));
            expect_group(1, job[c].eye, q.dx, q.dy, job[c].scale, c, job[c].tag, job_bank[c],
                         job_bank[c], 1'b0, 1'b0, be_groups[c].size() == 0);
            if (be_groups[c].size() == 0) begin
              job_issued_all[c] = 1'b1;
            end
          end
          last_rt  = 1'b0;
          last_ctx = c[CTX_W-1:0];
        end
        groups_checked++;
        group_seen_at[group_seen_index] = cyc;
        group_seen_index = (group_seen_index + 1) % 8;
      end
      if (exp_q.size() == 0) begin
        check(0, $sformatf("unexpected slot %s", slot_str(slot)));
        in_group = 1'b0;
      end else begin
        slot_t e_slot;
        e_slot = exp_q.pop_front();

        // a drain that changed within the last eight groups may or may not show as fill
        begin
          longint last_change;
          last_change = -1000;
          foreach (drain_changed_at[c]) begin
            last_change = (drain_changed_at[c] > last_change) ? drain_changed_at[c] : last_change;
          end
          if (!slot.bg && (last_change >= group_seen_at[group_seen_index] - 1)) begin
            e_slot.fill = slot.fill;
          end
        end

        // once busy has fallen for a draining context, none of its counted slots may follow
        if ((slot.be || (!slot.bg && !slot.fill)) && ctx_drain[slot.ctx] && idle_seen[slot.ctx])
        begin
          check(0, $sformatf("context %0d issued a slot after its busy fell", slot.ctx));
        end
        if (slot != e_slot) begin
          check(0, $sformatf("slot mismatch\n  got  %s\n  want %s", slot_str(slot), slot_str(e_slot)
                ));
        end
        slots_checked++;
        seen_yuv += int'(slot.plane);
        seen_rt_fill += int'(!slot.be && slot.fill);
        seen_be_fill += int'(slot.be && slot.fill);
        seen_rt_bg += int'(!slot.be && slot.bg);
        seen_be_bg += int'(slot.be && slot.bg);
        seen_partial += int'((slot.mask != {GROUP_PIX{1'b1}}) && !slot.bg && slot.group);
        seen_mesh += int'(!slot.group);
        seen_cut += int'(slot.first && (slot.live_quads != '1));
        in_group = !slot.last;
        if (slot.last) begin
          check(exp_q.size() == 0, "group ended early");
        end
      end
    end
  end

  // observe flips and prefetch launches
  always @(posedge clk) begin
    if (rst_n && models_on) begin
      // the flip cycle launches the slice-0 prefetch with the new bank
      if (launch_due) begin
        check(
            pf_valid && (pf_req.eye == launch_eye) && (pf_req.slice == 8'd0)
              && (pf_req.bank == launch_bank),
            "binding flip without its slice-0 prefetch");
        launch_due = 1'b0;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (pose_flip[e]) begin
          int target;
          target = !pose_bank[e];
          check(flight_pose[e][target] == 0, $sformatf(
                "pose flip of eye %0d with %0d slots of bank %0d in flight",
                e,
                flight_pose[e][target],
                target
                ));
          check(pose_pending[e], "pose flip without a pending commit");
          if (pose_flips[e] == 0) begin
            first_pose_flip_at[e] = cyc;
          end
          pose_flips[e]++;
          pose_flip_at[e] = cyc;
          eye_flip_at[e] = cyc;
        end
        if (capture[e]) begin
          int k;
          k = capture_bank[e];
          captures_taken++;
          foreach (job_live[c]) begin
            if (job_live[c] && (job[c].eye == e[0]) && (be_groups[c].size() != be_groups_total[c])) begin
              check(job_bank[c] != 2 + k, $sformatf(
                    "capture %0d of eye %0d taken again while context %0d renders from it", k, e, c));
            end
          end
          capture_at[e][k] = cyc;
        end
        if (bind_flip[e]) begin
          check(bind_pending[e], "binding flip without a pending commit");
          bind_flips[e]++;
          bind_flip_at[e] = cyc;
          eye_flip_at[e] = cyc;
          launch_due = 1'b1;
          launch_eye = e[0];
          launch_bank = !bind_bank[e];
        end
      end
    end
  end

  // stimulus models, all random draws in one block in a fixed order
  always @(posedge clk) begin
    if (!rst_n || !models_on) begin
      slot_ready <= 1'b0;
      retire_valid <= 1'b0;
      pf_ready <= 1'b0;
      pf_done <= '0;
      be_pass_valid <= 1'b0;
      be_pass_ctx <= '0;
      pass_q.delete();
    end else begin
      // The lookup model takes one pass per cycle, and each writeback slot
      // of context c takes pass_cost[c] passes.
      if (slot_valid && slot_ready && slot.be) begin
        for (int k = 0; k < pass_cost[slot.ctx]; k++) begin
          pass_q.push_back(int'(slot.ctx));
        end
      end
      if (pass_q.size() != 0) begin
        int pass_ctx;
        pass_ctx = pass_q.pop_front();
        be_pass_valid <= 1'b1;
        be_pass_ctx <= CTX_W'(pass_ctx);
        passes_taken[pass_ctx]++;
      end else begin
        be_pass_valid <= 1'b0;
      end

      // retire in issue order after a random delay
      if (slot_valid && slot_ready) begin
        flight_t f;
        f.slot = slot;
        f.due  = cyc + longint'(urange(3, retire_max));
        if (slot.be) begin
          f.due += longint'(retire_late[slot.ctx]);
        end
        flight_q.push_back(f);
        flight_pose[slot.eye][slot.pose_bank]++;
        flight_bind[slot.eye][slot.bind_bank]++;
        if (slot.be) begin
          flight_be[slot.ctx]++;
          issued_slots[slot.ctx]++;
          check(flight_be[slot.ctx] <= BE_CREDITS, "best-effort credits exceeded");
        end
        if (slot.be || (!slot.bg && !slot.fill)) begin
          flight_counted[slot.ctx]++;
        end
      end
      if (retire_valid) begin
        if (!retire.be && retire.last) begin
          rt_backlog[retire.eye] -= $countones(retire.live_quads);
          taken_owed[retire.eye] += $countones(retire.live_quads);
        end
        flight_pose[retire.eye][retire.pose_bank]--;
        flight_bind[retire.eye][retire.bind_bank]--;
        if (retire.be) begin
          flight_be[retire.ctx]--;
        end
        if (retire.be || (!retire.bg && !retire.fill)) begin
          flight_counted[retire.ctx]--;
        end
      end
      // retire the oldest due slot, skipping a throttled context
      begin
        int pick;
        pick = -1;
        foreach (flight_q[i]) begin
          if ((pick < 0) && (flight_q[i].due <= cyc)
              && !(flight_q[i].slot.be && (int'(flight_q[i].slot.ctx) == held_ctx))) begin
            pick = i;
          end
        end
        if ((pick >= 0) && (urange(0, 99) < retire_pct) && (cyc >= retire_hold_until)) begin
          retire_valid <= 1'b1;
          retire <= flight_q[pick].slot;
          flight_q.delete(pick);
        end else begin
          retire_valid <= 1'b0;
          retire <= '0;
        end
      end
      // count cycles in which a writeback context sits at its credit limit
      if (count_limited && ((flight_be[5] > CREDIT_LIMIT - 8) || (flight_be[6] > CREDIT_LIMIT - 8)
                            || (flight_be[7] > CREDIT_LIMIT - 8))) begin
        limited_cycles++;
      end
      if (held_ctx >= 0) begin
        peak_held = (flight_be[held_ctx] > peak_held) ? flight_be[held_ctx] : peak_held;
      end

      slot_ready <= (urange(0, 99) < ready_pct) && (pass_q.size() < 16);

      // the output takes one beat per eye and cycle, some cycles after the retire
      for (int e = 0; e < NUM_EYES; e++) begin
        quad_taken[e] <= (taken_owed[e] > 0) && (cyc >= taken_hold_until);
        if ((taken_owed[e] > 0) && (cyc >= taken_hold_until)) begin
          taken_owed[e]--;
        end
      end

      // a panel-timed sink sends a line per period whether it is written or not
      if (panel_on && (cyc >= panel_next)) begin
        for (int e = 0; e < NUM_EYES; e++) begin
          lines_consumed[e] <= lines_consumed[e] + 1'b1;
        end
        panel_next = cyc + panel_period;
      end

      // mesh prefetch answers after a short delay
      pf_ready <= (urange(0, 3) != 0);
      pf_done <= '0;
      for (int e = 0; e < NUM_EYES; e++) begin
        if (pf_busy[e]) begin
          if (pf_wait[e] == 0) begin
            pf_done[e] <= 1'b1;
            pf_busy[e] = 1'b0;
          end else begin
            pf_wait[e]--;
          end
        end
      end
      if (pf_valid && pf_ready) begin
        check(!pf_busy[pf_req.eye], "second prefetch before the first was done");
        pf_busy[pf_req.eye] = 1'b1;
        pf_wait[pf_req.eye] = urange(0, 5);
      end

      // pose and binding registers: take a flip, raise requests
      for (int e = 0; e < NUM_EYES; e++) begin
        if (pose_flip[e]) begin
          pose[e][!pose_bank[e]] <= pose_shadow[e];
          pose_bank[e] <= !pose_bank[e];
          pose_pending[e] <= 1'b0;
        end
        if (pose_raise_at[e] == cyc + 1) begin
          pose_pending[e] <= 1'b1;
        end
        if (capture[e]) begin
          pose[e][2+capture_bank[e]] <= pose[e][pose_bank[e]];
          bind_cfg[e][2+capture_bank[e]] <= bind_cfg[e][bind_bank[e]];
        end
        if (bind_flip[e]) begin
          bind_cfg[e][!bind_bank[e]] <= bind_shadow[e];
          bind_bank[e] <= !bind_bank[e];
          bind_pending[e] <= 1'b0;
        end
        if (bind_raise_at[e] == cyc + 1) begin
          bind_pending[e] <= 1'b1;
        end
      end

      // display sinks take completed lines
      if (consume_auto) begin
        for (int e = 0; e < NUM_EYES; e++) begin
          if ((completed_lines[e] > int'(lines_consumed[e])) && (urange(0, 99) < consume_pct)) begin
            lines_consumed[e] <= lines_consumed[e] + 1'b1;
          end
        end
      end

      // best-effort jobs: present, wait for the last quad and its retire, then the next
      for (int c = 0; c < NUM_CTX; c++) begin
        if (be_on && ctx_cfg[c].open && (ctx_cfg[c].be_class || (rt_jobs && c == 2))) begin
          if (job_live[c]) begin
            if (job_issued_all[c] && (job_fixed || (flight_be[c] == 0))) begin
              job_live[c] = 1'b0;
              job[c].valid <= 1'b0;
              jobs_done[c]++;
              job_gap[c] = job_fixed ? 0 : urange(2, 12);
            end
          end else if (job_gap[c] > 0) begin
            job_gap[c]--;
          end else begin
            job_t j;
            j = '0;
            j.valid = 1'b1;
            j.eye = job_fixed ? 1'b0 : 1'(urange(0, 1));
            j.scale = job_fixed ? 2'd0 : 2'(urange(0, 3));
            j.tag = TAG_W'(urange(0, 65535));
            // The design must see the valid low of the job that ended for one cycle, so the
            // new job goes out at the next edge only.
            job[c] <= j;
            plan_job(c, int'(j.scale));
            job_live[c] = 1'b1;
            job_seen_at[c] = cyc + 1;
            job_flip_seen[c] = eye_flip_at[j.eye];
            job_issued_all[c] = 1'b0;
          end
        end
      end
    end
    if (rst_n) begin
      cyc <= cyc + 1;
    end

    // cycle watchdog over the whole run
    total_cycles++;
    if (total_cycles > TOTAL_WATCHDOG) begin
      $display("ERROR cycle watchdog: %0d cycles", total_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // nothing is offered while the engine is in reset
  always @(posedge clk) begin
    if (!rst_n && (cyc > 0)) begin
      check(!slot_valid && !pf_valid && (pose_flip == '0) && (bind_flip == '0),
            "an output is active during reset");
    end
  end

  // busy must cover every counted slot in flight
  always @(posedge clk) begin
    if (rst_n && models_on) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_drain[c] && !ctx_busy[c]) begin
          idle_seen[c] = 1'b1;
        end
      end
      busy_cycles++;
      valid_cycles += int'(slot_valid);

      // count idle cycles while an eye drains before its next frame, or while
      // an eye waits after a skip
      if (!slot_valid && ((est_last_skip[0] >= cyc - 9) || (est_last_skip[1] >= cyc - 9))) begin
        skip_wait_cycles++;
      end else if (!slot_valid) begin
        for (int e = 0; e < NUM_EYES; e++) begin
          if ((rt_next_x[e] == 0) && (rt_next_y[e] == 0)) begin
            frame_wait_cycles++;
            break;
          end
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flight_counted[c] > 0) begin
          check(ctx_busy[c], $sformatf("context %0d has slots in flight but is not busy", c));
        end
      end
    end
  end

  // layer setup: partial, off-panel and empty rectangles, a YUV layer
  function automatic pose_t rect(int x0, int y0, int x1, int y1);
    pose_t p;
    p = '0;
    p.x0 = COORD_W'(x0);
    p.y0 = COORD_W'(y0);
    p.x1 = COORD_W'(x1);
    p.y1 = COORD_W'(y1);
    return p;
  endfunction

  function automatic bind_t layer_bind(bit enable, fmt_e fmt, bit protect);
    bind_t b;
    b = '0;
    b.enable = enable;
    b.fmt = fmt;
    b.protect = protect;
    return b;
  endfunction

  task automatic setup_config();
    glb = '0;
    glb.engine_en = 1'b1;
    glb.eye_en = 2'b11;
    glb.width = COORD_W'(WIDTH);
    glb.height = COORD_W'(HEIGHT);
    glb.lead_target = 4'd6;
    glb.be_quantum = 16'd16;

    ctx_cfg = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].open   = 1'b1;
      ctx_cfg[c].weight = 8'd1;
      ctx_cfg[c].secure = 1'b1;
    end
    ctx_cfg[5].be_class = 1'b1;
    ctx_cfg[5].secure = 1'b0;
    ctx_cfg[6].be_class = 1'b1;
    ctx_cfg[6].weight = 8'd2;
    ctx_cfg[7].be_class = 1'b1;
    ctx_cfg[7].weight = 8'd4;
    ctx_halted = '0;
    ctx_halted[4] = 1'b1;
    ctx_drain = '0;
    job = '0;

    slot_owner = '0;
    slot_owner[0] = '{valid: 1'b1, ctx: 3'd1};
    slot_owner[1] = '{valid: 1'b1, ctx: 3'd1};
    slot_owner[2] = '{valid: 1'b1, ctx: 3'd2};
    slot_owner[3] = '{valid: 1'b1, ctx: 3'd3};
    slot_owner[4] = '{valid: 1'b1, ctx: 3'd2};
    slot_owner[5] = '{valid: 1'b1, ctx: 3'd4};
    slot_owner[6] = '{valid: 1'b1, ctx: 3'd2};
    slot_owner[7] = '{valid: 1'b0, ctx: 3'd2};

    // keep every slot without an owner, as after reset, so that no owner change clears a capture
    if ($test$plusargs("no_owners")) begin
      slot_owner = '0;
    end

    pose = '0;
    bind_cfg = '0;
    // eye 0: full base, partial YUV in mesh mode, off-panel, protected layer past the corner
    pose[0][0][0] = rect(0, 0, WIDTH, HEIGHT);
    pose[0][0][1] = rect(5, 3, 37, 19);
    pose[0][0][2] = rect(100, 0, 200, 8);
    pose[0][0][3] = rect(40, 20, 70, 40);
    bind_cfg[0][0][0] = layer_bind(1, FMT_RGB10A2, 0);
    bind_cfg[0][0][1] = layer_bind(1, FMT_YUV420, 0);
    bind_cfg[0][0][2] = layer_bind(1, FMT_RGBA8, 0);
    bind_cfg[0][0][3] = layer_bind(1, FMT_RGBA8, 1);
    bind_cfg[0][0][1].mesh_mode = 1'b1;
    // eye 1: disabled base, halted owner in mesh mode, empty rectangle, no owner
    pose[1][0][0] = rect(0, 0, WIDTH, HEIGHT);
    pose[1][0][1] = rect(0, 0, WIDTH, 16);
    pose[1][0][2] = rect(30, 10, 30, 20);
    pose[1][0][3] = rect(0, 0, WIDTH, HEIGHT);
    bind_cfg[1][0][0] = layer_bind(0, FMT_RGBA8, 0);
    bind_cfg[1][0][1] = layer_bind(1, FMT_RGBA8, 0);
    bind_cfg[1][0][2] = layer_bind(1, FMT_RGBA8, 0);
    bind_cfg[1][0][3] = layer_bind(1, FMT_RGBA8, 0);
    bind_cfg[1][0][1].mesh_mode = 1'b1;

    // shadow values that a commit brings in
    for (int e = 0; e < NUM_EYES; e++) begin
      pose_shadow[e] = pose[e][0];
      bind_shadow[e] = bind_cfg[e][0];
    end
    pose_shadow[0][1] = rect(11, 0, 50, 30);
    pose_shadow[0][3] = rect(0, 0, 9, 9);
    bind_shadow[1][0] = layer_bind(1, FMT_YUV420, 0);
    bind_shadow[1][2] = layer_bind(1, FMT_RGBA8, 0);
    pose_shadow[1][2] = rect(30, 10, 33, 20);
  endtask

  // reset the engine and every model
  task automatic start_pass(int unsigned seed);
    // Drop reset at a falling edge and write the configuration one cycle later, so that no
    // rising edge sees the models, the design's flops and the reset check race with these writes.
    @(negedge clk);
    rst_n <= 1'b0;
    models_on <= 1'b0;
    @(negedge clk);
    rng = seed;
    setup_config();
    pose_bank = '0;
    pose_pending = '0;
    bind_bank = '0;
    bind_pending = '0;
    lines_consumed = '0;
    quad_taken = '0;
    skip_check_on = 1'b0;
    skipped_pairs = 0;
    next_group_skip = 0;
    panel_on = 1'b0;
    panel_period = 0;
    panel_next = 0;
    rt_jobs = 1'b0;
    flight_q.delete();
    exp_q.delete();
    retire_hold_until = 0;
    taken_hold_until = 0;
    in_group = 1'b0;
    launch_due = 1'b0;
    last_rt = 1'b0;
    last_eye = 1'b0;
    for (int e = 0; e < NUM_EYES; e++) begin
      pf_busy[e] = 1'b0;
      pf_wait[e] = 0;
      completed_lines[e] = 0;
      taken_owed[e] = 0;
      rt_backlog[e] = 0;
      produced_lines[e] = 0;
      frames_done[e] = 0;
      slices_seen[e] = 0;
      rt_next_x[e] = 0;
      rt_next_y[e] = 0;
      exp_pose_bank[e] = 1'b0;
      exp_bind_bank[e] = 1'b0;
      pose_switch_slice[e] = 1 << 30;
      bind_switch_frame[e] = 1 << 30;
      learn_pose[e] = 1'b0;
      learn_bind[e] = 1'b0;
      learned_slice[e] = -1;
      learned_frame[e] = -1;
      pose_flips[e] = 0;
      bind_flips[e] = 0;
      pose_flip_at[e] = -1;
      bind_flip_at[e] = -1;
      pose_raise_at[e] = -1;
      bind_raise_at[e] = -1;
      first_pose_flip_at[e] = -1;
      flight_pose[e] = '{default: 0};
      flight_bind[e] = '{default: 0};
      capture_at[e] = '{default: -1};
      eye_flip_at[e] = -1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      flight_be[c] = 0;
      issued_slots[c] = 0;
      pass_cost[c] = 1;
      retire_late[c] = 0;
      passes_taken[c] = 0;
      flight_counted[c] = 0;
      job_live[c] = 1'b0;
      job_issued_all[c] = 1'b0;
      job_gap[c] = 0;
      jobs_done[c] = 0;
      be_groups[c].delete();
    end
    job_fixed = 1'b0;
    drain_changed_at = '{default: -1000};
    idle_seen = '{default: 0};
    group_seen_at = '{default: 0};
    group_seen_index = 0;
    held_ctx = -1;
    peak_held = 0;
    retire_pct = 75;
    repeat (3) @(posedge clk);

    // release at a falling edge, so that the caller's own writes also land away from the clock
    @(negedge clk);
    cyc = 0;
    rst_n <= 1'b1;
    models_on = 1'b1;
  endtask

  task automatic run_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // wait until no display row pair starts for a while
  task automatic wait_quiet();
    int last_lines;
    int calm;
    calm = 0;
    last_lines = produced_lines[0] + produced_lines[1];
    while (calm < 150) begin
      @(posedge clk);
      if (produced_lines[0] + produced_lines[1] != last_lines) begin
        calm = 0;
        last_lines = produced_lines[0] + produced_lines[1];
      end else begin
        calm++;
      end
      if (cyc > WATCHDOG) begin
        return;
      end
    end
  endtask

  // final lead of an eye when nothing more is due
  function automatic int settled_lead(int lead);
    while ((lead < int'(glb.lead_target)) && (lead + 2 <= LINE_FIFO_LINES)) begin
      lead += 2;
    end
    return lead;
  endfunction

  task automatic test_walker();
    start_pass(32'h1234_5678);
    ready_pct = 70;
    retire_max = 220;
    consume_pct = 1;
    consume_auto = 1'b1;
    be_on = 1'b1;
    rt_jobs = 1'b1;
    while (((frames_done[0] < 3) || (frames_done[1] < 3) || (jobs_done[5] < 3) || (jobs_done[2] < 2)
            || (jobs_done[6] < 3) || (jobs_done[7] < 3)) && (cyc < WATCHDOG)) begin
      run_cycles(1000);
      $display("cycle %0d: frames %0d/%0d, jobs %0d/%0d/%0d, %0d groups and %0d slots checked", cyc,
               frames_done[0], frames_done[1], jobs_done[5], jobs_done[6], jobs_done[7],
               groups_checked, slots_checked);
      $fflush();
    end
    check(cyc < WATCHDOG, "cycle watchdog expired before the walker finished");
    $display("jobs of real-time context 2 done: %0d", jobs_done[2]);
    check(groups_checked > 0, "no group was checked");
    $display(
        "seen: %0d chroma, %0d/%0d fill, %0d/%0d background, %0d partial, %0d quad slots, %0d cut groups, %0d mid-tile resumes",
        seen_yuv, seen_rt_fill, seen_be_fill, seen_rt_bg, seen_be_bg, seen_partial, seen_mesh,
        seen_cut, seen_switch);
    check(
        (seen_yuv > 0) && (seen_rt_fill > 0) && (seen_be_fill > 0) && (seen_rt_bg > 0)
          && (seen_be_bg > 0) && (seen_partial > 0) && (seen_mesh > 0) && (seen_cut > 0)
          && (seen_switch > 0),
        "a walker case did not occur");
    $display("pacing checked at %0d row pair starts, %0d of them slice starts", pair_pace_checks,
             slice_pace_checks);

    // hold the retires of context 5 so that it runs out of credits mid-job
    begin
      int frames_before[NUM_EYES];
      int jobs_before  [ NUM_CTX];
      int slots_before [ NUM_CTX];
      int slots_free;
      int slots_held;

      // measure contexts 6 and 7 over the same time before the hold
      slots_before = issued_slots;
      run_cycles(6000);
      slots_free = issued_slots[6] + issued_slots[7] - slots_before[6] - slots_before[7];
      frames_before = frames_done;
      jobs_before   = jobs_done;
      while ((!job_live[5] || (be_groups[5].size() < 100)) && (cyc < WATCHDOG)) begin
        @(posedge clk);
      end
      slots_before = issued_slots;
      held_ctx = 5;
      run_cycles(6000);
      slots_held = issued_slots[6] + issued_slots[7] - slots_before[6] - slots_before[7];
      $display("throttled context 5: %0d slots in flight at most, frames %0d/%0d, jobs %0d/%0d/%0d, slots of contexts 6 and 7 in 6000 cycles %0d before and %0d during the hold",
               peak_held, frames_done[0], frames_done[1], jobs_done[5], jobs_done[6], jobs_done[7],
               slots_free, slots_held);
      $fflush();
      check(peak_held > CREDIT_LIMIT, "context 5 never ran out of credits");
      check((frames_done[0] > frames_before[0]) && (frames_done[1] > frames_before[1]),
            "display stalled behind a throttled context");
      // The held context may keep its turn for 1024 cycles before it is passed over.
      check(slots_held * 6000 * 10 >= slots_free * (6000 - 1024) * 9,
            "writeback slowed behind a throttled context");

      // A job can be a whole 64 x 32 image, so give both a bounded time to end one.
      while (((jobs_done[6] == jobs_before[6]) || (jobs_done[7] == jobs_before[7]))
             && (cyc < WATCHDOG) && (issued_slots[6] + issued_slots[7] - slots_before[6]
                                     - slots_before[7] < 20000)) begin
        run_cycles(100);
      end
      $display("contexts 6 and 7 done with jobs %0d/%0d at cycle %0d", jobs_done[6], jobs_done[7],
               cyc);
      check((jobs_done[6] > jobs_before[6]) && (jobs_done[7] > jobs_before[7]),
            "writeback stalled behind a throttled context");
      held_ctx = -1;
      jobs_before = jobs_done;
      while ((jobs_done[5] == jobs_before[5]) && (cyc < WATCHDOG)) begin
        run_cycles(100);
      end
      check(jobs_done[5] > jobs_before[5], "throttled context did not resume");
      $display("context 5 resumed and finished its job at cycle %0d", cyc);
    end

    // drain a writeback context mid-job and a display layer owner, wait for busy to fall
    begin
      int waited;
      while ((!job_live[5] || (be_groups[5].size() < 60)) && (cyc < WATCHDOG)) begin
        @(posedge clk);
      end
      @(posedge clk);
      ctx_drain[5] <= 1'b1;
      ctx_drain[1] <= 1'b1;
      drain_changed_at[5] = cyc;
      drain_changed_at[1] = cyc;
      waited = 0;
      while ((ctx_busy[5] || ctx_busy[1] || !ctx_drain[5]) && (waited < 5000)) begin
        @(posedge clk);
        waited++;
      end
      $display("drain of contexts 1 and 5: busy fell after %0d cycles", waited);
      $fflush();
      check(waited < 5000, "busy did not fall during a drain");
      run_cycles(2000);
      check(idle_seen[5] && idle_seen[1], "drain idle not observed");
      @(posedge clk);
      ctx_drain[5] <= 1'b0;
      ctx_drain[1] <= 1'b0;
      drain_changed_at[5] = cyc;
      drain_changed_at[1] = cyc;
      idle_seen[5] = 1'b0;
      idle_seen[1] = 1'b0;
      run_cycles(3000);
    end

    // many short drains at random moments with fast retires
    retire_max = 6;
    for (int k = 0; k < 300; k++) begin
      int c;
      int waited;
      c = (k % 2 == 0) ? 3 : 7;
      run_cycles(urange(5, 60));
      ctx_drain[c] <= 1'b1;
      drain_changed_at[c] = cyc;
      waited = 0;
      while ((ctx_busy[c] || !ctx_drain[c]) && (waited < 5000)) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 5000, "busy did not fall during a short drain");
      run_cycles(urange(1, 20));
      ctx_drain[c] <= 1'b0;
      drain_changed_at[c] = cyc;
      @(posedge clk);
      idle_seen[c] = 1'b0;
    end
    $display("300 short drains done at cycle %0d", cyc);

    // commits while writeback jobs run, so jobs span commits and captures are taken again
    retire_max = 120;
    for (int e = 0; e < NUM_EYES; e++) begin
      learn_pose[e] = 1'b1;
      learn_bind[e] = 1'b1;
    end
    for (int k = 0; k < 40; k++) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        int x0;
        int y0;
        x0 = urange(0, WIDTH - 8);
        y0 = urange(0, HEIGHT - 8);
        pose_shadow[e][urange(0, 3)] = rect(x0, y0, x0 + urange(1, WIDTH), y0 + urange(1, HEIGHT));
        pose_raise_at[e] = cyc + urange(2, 40);
        if (k % 4 == 0) begin
          bind_raise_at[e] = cyc + urange(2, 40);
        end
      end
      run_cycles(urange(200, 700));
    end
    $display("commits during writeback done at cycle %0d: %0d captures taken, %0d shared",
             cyc, captures_taken, captures_shared);

    // stop all work and check that every in-flight count returns to zero
    be_on = 1'b0;
    while ((job_live[2] || job_live[5] || job_live[6] || job_live[7]) && (cyc < WATCHDOG)) begin
      run_cycles(100);
    end
    glb.engine_en <= 1'b0;
    run_cycles(2000);
    $display("engine stopped: %0d slots in flight, busy %b", flight_q.size(), ctx_busy);
    check(flight_q.size() == 0, "slots still in flight after the engine stopped");
    check(ctx_busy == '0, "context busy left set after every slot retired");

    // Run at full rate: the sinks take every line, the slot port is always
    // ready and slots retire as fast as they issue, so pacing holds only
    // while an eye's previous frame retires.
    start_pass(32'h0000_beef);
    ready_pct = 100;
    retire_max = 30;
    retire_pct = 100;
    consume_pct = 100;
    consume_auto = 1'b1;
    be_on = 1'b0;
    run_cycles(500);
    busy_cycles  = 0;
    valid_cycles = 0;
    frame_wait_cycles = 0;
    skip_wait_cycles = 0;
    run_cycles(6000);
    $display("full rate: o_slot_valid in %0d of %0d cycles, %0d idle before a frame start, %0d after skips",
             valid_cycles, busy_cycles, frame_wait_cycles, skip_wait_cycles);
    check(valid_cycles * 100 >= (busy_cycles - frame_wait_cycles - skip_wait_cycles) * 99,
          "slot port below one slot per clock");
    $display("writeback captures: %0d taken, %0d job starts shared one", captures_taken,
             captures_shared);
    check(captures_taken > 0 && captures_shared > 0, "captures not exercised");
  endtask

  task automatic test_slack();
    start_pass(32'h0bad_cafe);
    ready_pct = 80;
    retire_max = 40;
    consume_auto = 1'b0;
    be_on = 1'b0;
    for (int step = 0; step < 40; step++) begin
      wait_quiet();
      for (int e = 0; e < NUM_EYES; e++) begin
        check(lead_of(e) == settled_lead(lead_of(e)), $sformatf(
              "eye %0d stopped at lead %0d with target %0d", e, lead_of(e), glb.lead_target));
      end
      $display("step %0d cycle %0d: target %0d, leads %0d and %0d, %0d row pair starts checked",
               step, cyc, glb.lead_target, lead_of(0), lead_of(1), order_checks);
      $fflush();
      @(posedge clk);
      if (step == 10) begin
        glb.lead_target <= 4'd15;
      end else if (step >= 30 && step < 34) begin
        glb.lead_target <= 4'(step - 30);
      end else if (step > 10 && (step % 5 == 0)) begin
        glb.lead_target <= 4'(urange(1, 15));
      end

      // move the leads as the scheduler's copy of the target changes
      @(posedge clk);
      if (step == 0) begin
        lines_consumed[0] <= lines_consumed[0] + 16'd2;
        lines_consumed[1] <= lines_consumed[1] + 16'd4;
      end else begin
        for (int e = 0; e < NUM_EYES; e++) begin
          int room;
          room = completed_lines[e] - int'(lines_consumed[e]);
          if (step >= 30 && step < 34) begin
            lines_consumed[e] <= lines_consumed[e] + 16'(room - step % 2);
          end else begin
            lines_consumed[e] <= lines_consumed[e] + 16'(urange(0, room));
          end
        end
      end
    end
    check(order_checks > 50, "too few row pair starts checked");
    check(cyc < WATCHDOG, "cycle watchdog expired in the slack test");
  endtask

  // stall the slot port while the sinks run ahead, then check the skip and the recovery
  task automatic test_recover();
    start_pass(32'h5eed_0004);
    ready_pct = 100;
    retire_max = 30;
    consume_auto = 1'b0;
    be_on = 1'b0;
    skip_check_on = 1'b1;
    wait_quiet();
    for (int round = 0; round < 30; round++) begin
      int skipped_before;
      skipped_before = skipped_pairs;
      ready_pct = 0;
      run_cycles(20);
      for (int e = 0; e < NUM_EYES; e++) begin
        lines_consumed[e] <= 16'(produced_lines[e] + urange(0, 3 * SLICE_LINES));
      end
      run_cycles(urange(20, 200));
      ready_pct = (round % 3 == 0) ? 100 : 60;
      wait_quiet();
      for (int e = 0; e < NUM_EYES; e++) begin
        check(lead_of(e) == settled_lead(lead_of(e)), $sformatf(
              "eye %0d recovered to lead %0d with target %0d", e, lead_of(e), glb.lead_target));
      end
      $display("round %0d cycle %0d: %0d row pairs skipped, leads %0d and %0d", round, cyc,
               skipped_pairs - skipped_before, lead_of(0), lead_of(1));
      $fflush();
    end
    check(skipped_pairs > 20, $sformatf("only %0d row pairs skipped", skipped_pairs));
    check(frames_done[0] > 0 && frames_done[1] > 0, "no frame completed across the stalls");
    check(cyc < WATCHDOG, "cycle watchdog expired in the recovery test");
  endtask

  // A panel-timed sink keeps scanning while retires are held, so an eye falls
  // behind and must skip to the first row pair it can still deliver in time.
  task automatic test_skip();
    int skipped_before;
    int lead_min;
    longint untaken_max;
    start_pass(32'h5eed_0009);
    ready_pct = 100;
    retire_max = 20;
    consume_auto = 1'b0;
    be_on = 1'b0;
    wait_quiet();
    panel_period = 2 * WIDTH;
    panel_next = cyc + panel_period;
    panel_on = 1'b1;

    // on time
    run_cycles(2 * HEIGHT * panel_period);
    $display("cycle %0d: on time, %0d row pairs skipped, %0d grants checked", cyc, skipped_pairs,
             est_grant_checks);
    check((skipped_pairs == 0) && (est_skips == 0), $sformatf(
          "%0d row pairs skipped while the eyes kept up", est_skips));

    // late, then recovering
    for (int round = 0; round < 6; round++) begin
      skipped_before = est_skips;
      // hold the retires, or the output's takes behind retired quads
      if (round % 2 == 0) begin
        retire_hold_until = cyc + longint'((10 + 2 * round) * panel_period);
      end else begin
        taken_hold_until = cyc + longint'((10 + 2 * round) * panel_period);
      end
      lead_min = 1000;
      untaken_max = 0;
      repeat ((10 + 2 * round) * panel_period + 3 * HEIGHT * panel_period / 2) begin
        @(posedge clk);
        lead_min = (lead_of(0) < lead_min) ? lead_of(0) : lead_min;
        untaken_max = (est_untaken[0] > untaken_max) ? est_untaken[0] : untaken_max;
      end
      $display("round %0d cycle %0d: %0d row pairs skipped, leads %0d and %0d, lowest lead %0d and most untaken quads %0d of eye 0",
               round, cyc, est_skips - skipped_before, lead_of(0), lead_of(1), lead_min, untaken_max);
      $fflush();
    end
    panel_on = 1'b0;
    check(est_skips > 10, $sformatf("only %0d row pairs skipped", est_skips));
    check(est_skips_ahead > 0, "no row pair skipped on the estimate with the lead above zero");
    check(skipped_pairs == est_skips, $sformatf("%0d skipped row pairs seen in the slots, %0d decided",
                                               skipped_pairs, est_skips));
    check(est_grant_checks > 100, $sformatf("only %0d row pair grants checked", est_grant_checks));
    $display("%0d skips, %0d of them with the lead above zero, and %0d grants checked against the estimate",
             est_skips, est_skips_ahead, est_grant_checks);
    check(cyc < WATCHDOG, "cycle watchdog expired in the skip test");
  endtask

  // pose commit raised at a given cycle, a second one right after the first flip
  task automatic pose_pass(longint raise, int switch_slice, bit learn, int unsigned seed);
    bit second;
    start_pass(seed);
    ready_pct = 75;
    retire_max = 120;
    consume_pct = 3;
    consume_auto = 1'b1;
    be_on = 1'b1;
    pose_raise_at[0] = raise;
    learn_pose[0] = learn;
    pose_switch_slice[0] = switch_slice;
    second = 1'b0;
    while ((cyc < raise + 8000) && (cyc < WATCHDOG)) begin
      @(posedge clk);
      if ((pose_flips[0] == 1) && !second) begin
        second = 1'b1;
        pose_shadow[0][1] = rect(0, 5, 20, 25);
        pose_raise_at[0] = cyc + 2;
        retire_hold_until = cyc + 1500;
      end
    end
    check(pose_flips[0] == 2, $sformatf("pose flips %0d, want 2", pose_flips[0]));
    check(slices_seen[0] > learned_slice[0] + 4, "too few slices after the pose commit");
  endtask

  // binding commit raised at a given cycle
  task automatic bind_pass(longint raise, int switch_frame, bit learn, int unsigned seed);
    start_pass(seed);
    ready_pct = 75;
    retire_max = 120;
    consume_pct = 3;
    consume_auto = 1'b1;
    be_on = 1'b1;
    bind_raise_at[1] = raise;
    learn_bind[1] = learn;
    bind_switch_frame[1] = switch_frame;
    while ((cyc < raise + 9000) && (cyc < WATCHDOG)) begin
      @(posedge clk);
    end
    check(bind_flips[1] == 1, $sformatf("binding flips %0d, want 1", bind_flips[1]));
    check(frames_done[1] >= 3, "too few frames after the binding commit");
  endtask

  task automatic test_commit();
    longint      flip_cycle;
    longint      launch;
    int          slice_index;
    int          frame_index;
    int unsigned seed;

    seed = 32'h5eed_0001;

    // calibrate: the slice start that a commit raised at cycle 2500 lands on
    pose_pass(2500, 0, 1'b1, seed);
    flip_cycle  = first_pose_flip_at[0];
    slice_index = learned_slice[0];
    check(flip_cycle >= 2500, "pose flip before the request was visible");
    check(slice_index > 0, "no slice carried the new pose");
    $display("pose calibration: raised at 2500, flip at cycle %0d, first new slice %0d",
             flip_cycle, slice_index);
    $fflush();

    // the same run with the request visible one cycle before, at and after that start
    for (int offset = -1; offset <= 1; offset++) begin
      pose_pass(flip_cycle + offset, (offset <= 0) ? slice_index : slice_index + 1, 1'b0, seed);
      $display("pose pass: visible from cycle %0d, flip at %0d, %0d slots checked",
               flip_cycle + offset, first_pose_flip_at[0], slots_checked);
      $fflush();
      if (offset <= 0) begin
        check(first_pose_flip_at[0] == flip_cycle, "pose flip not at the slice start");
      end else begin
        check(first_pose_flip_at[0] > flip_cycle, "pose flip taken by a slice start before it");
      end
    end

    // calibrate the binding commit of eye 1
    bind_pass(2300, 0, 1'b1, seed + 1);
    launch = bind_flip_at[1];
    frame_index = learned_frame[1];
    check(frame_index > 0, "no frame carried the new binding");
    $display("binding calibration: raised at 2300, flip at cycle %0d, first new frame %0d", launch,
             frame_index);
    $fflush();

    for (int offset = -1; offset <= 1; offset++) begin
      bind_pass(launch + offset, (offset <= 0) ? frame_index : frame_index + 1, 1'b0, seed + 1);
      $display("binding pass: visible from cycle %0d, flip at %0d, %0d slots checked",
               launch + offset, bind_flip_at[1], slots_checked);
      $fflush();
      if (offset <= 0) begin
        check(bind_flip_at[1] == launch, "binding flip not at the frame commit point");
      end else begin
        check(bind_flip_at[1] > launch, "binding flip taken by a commit point before it");
      end
    end
  endtask

  // weighted shares of three backlogged writeback contexts
  task automatic test_drr(input int retire_rate, input int heavy_cost);
    int total;
    int weight_sum;
    start_pass(32'h00d0_0d1e);
    glb.eye_en = 2'b00;
    glb.be_quantum = 16'd64;
    ready_pct = 100;
    retire_max = 20;
    consume_auto = 1'b0;
    be_on = 1'b1;
    job_fixed = 1'b1;
    retire_pct = retire_rate;
    pass_cost[7] = heavy_cost;
    $display("retire rate %0d%% of cycles, %0d lookup passes per slot of context 7", retire_rate,
             heavy_cost);
    run_cycles(2000);
    for (int c = 0; c < NUM_CTX; c++) begin
      issued_slots[c] = 0;
      passes_taken[c] = 0;
    end
    limited_cycles = 0;
    count_limited = 1'b1;
    for (int k = 0; k < 10; k++) begin
      run_cycles(20000);
      $display("cycle %0d: slots %0d/%0d/%0d, passes %0d/%0d/%0d, %0d groups checked, %0d credit-limited cycles",
               cyc, issued_slots[5], issued_slots[6], issued_slots[7], passes_taken[5],
               passes_taken[6], passes_taken[7], groups_checked, limited_cycles);
      $fflush();
    end
    count_limited = 1'b0;

    // the shares are measured in the passes that the round robin charges
    total = passes_taken[5] + passes_taken[6] + passes_taken[7];
    weight_sum = 0;
    for (int c = 5; c < NUM_CTX; c++) begin
      weight_sum += int'(ctx_cfg[c].weight);
    end
    for (int c = 5; c < NUM_CTX; c++) begin
      real share;
      real want;
      share = real'(passes_taken[c]) / real'(total);
      want  = real'(ctx_cfg[c].weight) / real'(weight_sum);
      $display("context %0d weight %0d: share of passes %0.4f, want %0.4f", c, ctx_cfg[c].weight,
               share, want);
      target_miss((share >= want * 0.95) && (share <= want * 1.05), "share",
                  $sformatf("context %0d share off by more than 5%%", c));
    end

    // check that the run was limited the way it meant to be
    if (retire_rate < 100) begin
      check(limited_cycles > 20000, "retires did not hold the contexts at their credit limit");
      target_miss(issued_slots[5] + issued_slots[6] + issued_slots[7]
                  > 200000 * retire_rate / 100 * 9 / 10, "slots", "retire slots left unused");
    end else if (heavy_cost > 1) begin
      target_miss(total > 200000 * 9 / 10, "slots", "lookup passes left unused");
    end else begin
      target_miss(total > 100000, "slots", "too few writeback slots in the share run");
    end
  endtask

  // Free every staging entry 400 cycles after its last slot retires, so that
  // the staging entries, not the credits, bound each context. The turn
  // holder must keep its turn while it waits, and the passes must still
  // follow the weights.
  task automatic test_drr_stage();
    int total;
    int weight_sum;
    start_pass(32'h057a_6e40);
    glb.eye_en = 2'b00;
    glb.be_quantum = 16'd64;
    ready_pct = 100;
    retire_max = 20;
    consume_auto = 1'b0;
    be_on = 1'b1;
    job_fixed = 1'b1;
    retire_pct = 100;
    stage_delay = 400;
    $display("staging entries freed %0d cycles after the retire", stage_delay);
    run_cycles(2000);
    for (int c = 0; c < NUM_CTX; c++) begin
      issued_slots[c] = 0;
      passes_taken[c] = 0;
    end
    stage_limited_cycles = 0;
    count_stage_limited = 1'b1;
    for (int k = 0; k < 10; k++) begin
      run_cycles(20000);
      $display("cycle %0d: slots %0d/%0d/%0d, passes %0d/%0d/%0d, %0d staging-limited cycles",
               cyc, issued_slots[5], issued_slots[6], issued_slots[7], passes_taken[5],
               passes_taken[6], passes_taken[7], stage_limited_cycles);
      $fflush();
    end
    count_stage_limited = 1'b0;

    total = passes_taken[5] + passes_taken[6] + passes_taken[7];
    weight_sum = 0;
    for (int c = 5; c < NUM_CTX; c++) begin
      weight_sum += int'(ctx_cfg[c].weight);
    end
    for (int c = 5; c < NUM_CTX; c++) begin
      real share;
      real want;
      share = real'(passes_taken[c]) / real'(total);
      want  = real'(ctx_cfg[c].weight) / real'(weight_sum);
      $display("context %0d weight %0d: share of passes %0.4f, want %0.4f", c, ctx_cfg[c].weight,
               share, want);
      check((share >= want * 0.95) && (share <= want * 1.05), $sformatf(
            "context %0d share off by more than 5%%", c));
    end
    check(stage_limited_cycles > 60000, "the staging entries did not bound the contexts");
    check(total > 20000, "too few writeback slots in the staging run");
    stage_delay = 0;
  endtask

  // Run the share scenario of test_drr twice from one reset state, the
  // second time with every slot of context 5 retiring 1100 cycles late, as
  // a thrashing context's slots do. Context 5 keeps its turn while it waits,
  // so its idle cycles must be charged to it, and the passes of contexts 6
  // and 7 must move by less than 5% between the runs.
  task automatic drr_idle_run(input int late, output int passes[NUM_CTX], output int held);
    start_pass(32'h1d1e_0c05);
    glb.eye_en = 2'b00;
    glb.be_quantum = 16'd64;
    ready_pct = 100;
    retire_max = 20;
    consume_auto = 1'b0;
    be_on = 1'b1;
    job_fixed = 1'b1;
    retire_pct = 100;
    retire_late[5] = late;
    run_cycles(4000);
    for (int c = 0; c < NUM_CTX; c++) begin
      passes_taken[c] = 0;
    end
    limited_cycles = 0;
    count_limited = 1'b1;
    for (int k = 0; k < 5; k++) begin
      run_cycles(20000);
      $display("cycle %0d: context 5 slots %0d late, passes %0d/%0d/%0d, %0d credit-limited cycles",
               cyc, late, passes_taken[5], passes_taken[6], passes_taken[7], limited_cycles);
      $fflush();
    end
    count_limited = 1'b0;
    passes = passes_taken;
    held = limited_cycles;
  endtask

  task automatic test_drr_idle();
    int alone[NUM_CTX];
    int beside[NUM_CTX];
    int held_alone;
    int held_beside;
    drr_idle_run(0, alone, held_alone);
    drr_idle_run(1100, beside, held_beside);
    for (int c = 6; c < NUM_CTX; c++) begin
      real move;
      move = (real'(beside[c]) - real'(alone[c])) / real'(alone[c]);
      $display("context %0d weight %0d: %0d passes with context 5 on time, %0d with it late, moved %0.2f%% (bound 5%%)",
               c, ctx_cfg[c].weight, alone[c], beside[c], 100.0 * move);
      target_miss((move > -0.05) && (move < 0.05), "share",
                  $sformatf("context %0d passes moved by more than 5%% beside a late context", c));
    end
    $display("context 5: %0d passes on time and %0d late, %0d and %0d credit-limited cycles",
             alone[5], beside[5], held_alone, held_beside);
    check(beside[5] > 0, "the late context took no pass");
    check(beside[5] < alone[5] / 2, "the late context was not held by its retires");
    check(alone[6] + alone[7] > 60000, "too few passes in the run with every context on time");
  endtask

  // Keep back context 6's staging frees for a while. It must stop at 128
  // quads without an entry while contexts 5 and 7 carry on, and resume
  // once the frees come.
  task automatic test_stage();
    int start_slots[NUM_CTX];
    int held[NUM_CTX];
    start_pass(32'h05da_9e01);
    glb.eye_en = 2'b00;
    glb.be_quantum = 16'd64;
    ready_pct = 100;
    retire_max = 20;
    consume_auto = 1'b0;
    be_on = 1'b1;
    job_fixed = 1'b1;
    retire_pct = 100;
    run_cycles(2000);

    stage_held_ctx = 6;
    for (int c = 0; c < NUM_CTX; c++) begin
      start_slots[c] = issued_slots[c];
    end
    run_cycles(20000);
    for (int c = 0; c < NUM_CTX; c++) begin
      held[c] = issued_slots[c] - start_slots[c];
    end
    $display("frees of context 6 kept back: %0d quads owed, peak %0d; slots issued %0d/%0d/%0d",
             stage_owed[6], stage_peak[6], held[5], held[6], held[7]);
    check(stage_peak[6] > WB_STAGE_QUADS - GROUP_QUADS, "context 6 did not reach its staging limit");
    check(stage_owed[6] > WB_STAGE_QUADS - GROUP_QUADS, "context 6 did not wait at its staging limit");
    check(held[5] > 0 && held[7] > 0 && held[5] + held[7] > 8000,
          "contexts 5 and 7 slowed beside context 6");

    stage_held_ctx = -1;
    start_slots[6] = issued_slots[6];
    run_cycles(5000);
    $display("frees given back: context 6 issued %0d slots in 5000 cycles", issued_slots[6] - start_slots[6]);
    check(issued_slots[6] > start_slots[6], "context 6 did not resume after its frees");
    check(stage_errors == 0, $sformatf("%0d quads issued without a staging entry", stage_errors));
    check(vtx_errors == 0, $sformatf("%0d tile entry errors", vtx_errors));
  endtask

  // Retire slowly while the sinks take every line, so that backlogs build
  // up. Each slice must wait for its eye's backlog and the walker must
  // serve other work meanwhile.
  task automatic test_pace();
    int wait_cycles[2];
    int served[2];
    start_pass(32'h9ace_0001);
    ready_pct = 100;
    retire_max = 400;
    retire_pct = 100;
    consume_pct = 100;
    consume_auto = 1'b1;
    be_on = 1'b1;
    wait_cycles = '{default: 0};
    served = '{default: 0};
    for (int k = 0; k < 40; k++) begin
      for (int n = 0; n < 1000; n++) begin
        @(posedge clk);
        for (int e = 0; e < NUM_EYES; e++) begin
          if ((rt_next_x[e] == 0) && due_of(e) && !in_group && (exp_q.size() == 0)) begin
            int kind;
            kind = -1;
            if (((rt_next_y[e] % SLICE_LINES == 0) && (rt_backlog[e] > SLICE_START_QUADS + PIPE_QUADS))
                || ((rt_next_y[e] == 0) && (rt_backlog[e] > FRAME_START_QUADS + PIPE_QUADS)))
            begin
              kind = 0;
            end else if (rt_backlog[e] + WIDTH / 2 > RT_BACKLOG_QUADS + PIPE_QUADS) begin
              kind = 1;
            end
            if (kind >= 0) begin
              wait_cycles[kind]++;
              if (slot_valid && slot_ready && (slot.be || (slot.eye != e[0]))) begin
                served[kind]++;
              end
            end
          end
        end
      end
      $display("cycle %0d: frames %0d/%0d, backlogs %0d/%0d, slice waits %0d cycles (%0d slots of other work), row pair waits %0d cycles (%0d slots)",
               cyc, frames_done[0], frames_done[1], rt_backlog[0], rt_backlog[1], wait_cycles[0],
               served[0], wait_cycles[1], served[1]);
      $fflush();
    end
    $display("pacing checked at %0d row pair starts, %0d of them slice starts", pair_pace_checks,
             slice_pace_checks);
    check((frames_done[0] > 1) && (frames_done[1] > 1), "display stalled under pacing");
    check((slice_pace_checks > 8) && (pair_pace_checks > 60), "too few row pairs checked");
    check((wait_cycles[0] > 0) && (served[0] > 0),
          "no slice start waited on its backlog while other work went ahead");
    if (RT_BACKLOG_QUADS < 4 * WIDTH) begin
      check((wait_cycles[1] > 0) && (served[1] > 0),
            "no row pair waited on its backlog while other work went ahead");
    end
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    groups_checked = 0;
    slots_checked = 0;
    order_checks = 0;
    models_on = 1'b0;
    rst_n = 1'b0;
    ready_pct = 70;
    retire_max = 50;
    consume_pct = 2;
    consume_auto = 1'b1;
    be_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "walker";
    end
    void'($value$plusargs("width=%d", WIDTH));
    void'($value$plusargs("height=%d", HEIGHT));
    $display("panel %0d x %0d", WIDTH, HEIGHT);
    $display("slr_sched_tb: test %s", test_name);
    case (test_name)
      "walker": test_walker();
      "slack": test_slack();
      "commit": test_commit();
      "drr": test_drr(100, 1);
      "drr_pass": test_drr(100, 3);
      "drr_retire": test_drr(40, 1);
      "recover": test_recover();
      "skip": test_skip();
      "stage": test_stage();
      "drr_stage": test_drr_stage();
      "drr_idle": test_drr_idle();
      "pace": test_pace();
      default: check(0, {"unknown test ", test_name});
    endcase
    check(stage_errors == 0, $sformatf("%0d quads issued without a staging entry", stage_errors));
    check(vtx_errors == 0, $sformatf("%0d tile entry errors", vtx_errors));
    $display("%0d groups and %0d slots checked, %0d errors, %0d targets missed", groups_checked,
             slots_checked, errors, target_misses.size());
    if (errors == 0 && target_misses.size() == 0) begin
      $display("TEST PASSED");
    end else if (errors == 0) begin
      $display("TEST MISSED %s: %s", test_name, slr_tb_miss_pkg::tag_list(target_misses));
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
