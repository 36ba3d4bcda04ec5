// Enable, grant and owner-change cases

  localparam longint unsigned EN_TEX0 = 40'h87_0000_0000;
  localparam longint unsigned EN_TEX1 = 40'h87_1000_0000;
  localparam int EN_PANEL = 64;
  localparam int EN_OFF_LINE = 16;
  localparam int EN_ON_LINE = 40;

  // ---------------------------------------------------------------------------
  // row pairs skipped and granted, from the scheduler's grant and skip pulses

  bit              grant_on = 1'b0;
  bit              grant_leads = 1'b0;
  int              grant_skips[2] = '{0, 0};
  longint unsigned grant_cycle[2][$];
  int              grant_sent[2][$];
  longint unsigned grant_last[2] = '{0, 0};
  longint unsigned grant_prev[2][$];
  int              grant_frame[2] = '{-1, -1};
  int              grant_pairs[2] = '{0, 0};
  int              grant_late[2] = '{0, 0};
  int              grant_late_after_slice[2] = '{0, 0};
  int              grant_wrong[2] = '{0, 0};
  int              grant_lead_min[2] = '{1000, 1000};
  int              grant_prev_lead[2] = '{1000, 1000};

  // Lines that output e has sent completely since reset.
  function automatic int grant_sent_lines(input int eye);
    int height = env.shadow_cfg[eye].height;
    return (eye == 0) ? int'(sink0.frames_done) * height + sink0.line :
                        int'(sink1.frames_done) * height + sink1.line;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) begin
        grant_cycle[e].delete();
        grant_sent[e].delete();
        grant_prev[e].delete();
      end
    end else if (grant_on) begin
      int eye;

      // skips carry no row pair, so only grants without a skip are queued
      for (int e = 0; e < 2; e++) begin
        if (u_dut.u_sched.u_rt.o_skip[e]) grant_skips[e]++;
      end
      if (u_dut.u_sched.u_walker.o_decide && u_dut.u_sched.u_rt.o_rt_pick) begin
        eye = int'(u_dut.u_sched.u_rt.o_rt_eye);
        if (!u_dut.u_sched.u_rt.o_skip[eye]) begin
          grant_cycle[eye].push_back(cycle);
          grant_sent[eye].push_back(grant_sent_lines(eye));
          grant_prev[eye].push_back(grant_last[eye]);
          grant_last[eye] = cycle;
        end
      end

      // match each row pair's first slot with its grant
      if (grant_leads && u_dut.slot_valid && u_dut.slot_ready && !u_dut.slot.be &&
          u_dut.slot.first && u_dut.slot.x == '0) begin
        int height;
        int y;
        longint unsigned at;
        longint unsigned prev;
        int sent;
        int lead;
        bit frame_begun;
        bit may_skip;
        eye = int'(u_dut.slot.eye);
        height = env.shadow_cfg[eye].height;
        y = int'(u_dut.slot.y);
        if (y == 0) grant_frame[eye]++;
        grant_pairs[eye]++;
        if (grant_cycle[eye].size() == 0) begin
          grant_wrong[eye]++;
        end else begin
          at = grant_cycle[eye].pop_front();
          sent = grant_sent[eye].pop_front();
          prev = grant_prev[eye].pop_front();
          lead = grant_frame[eye] * height + y - sent;
          frame_begun = sent > grant_frame[eye] * height;
          may_skip = (y % SLICE_LINES != 0) && (y != height - 2) && frame_begun;

          // The sink's count can run one line ahead of the scheduler's, so
          // only a lead of -1 or less is certain to be 0 or less there.
          if (lead < grant_lead_min[eye]) grant_lead_min[eye] = lead;
          if (lead <= 0) begin
            grant_late[eye]++;
            if (y % SLICE_LINES == 2 && grant_prev_lead[eye] <= 0) grant_late_after_slice[eye]++;
          end
          if (lead <= -1 && may_skip && at - prev > 6) begin
            env.check_fail($sformatf("eye %0d frame %0d: row pair %0d granted at cycle %0d with a lead of %0d lines, %0d cycles after the previous grant, where it must be skipped",
                                     eye, grant_frame[eye], y, at, lead, at - prev));
          end
          grant_prev_lead[eye] = lead;
        end
      end
    end
  end

  function automatic void grant_clear();
    for (int e = 0; e < 2; e++) begin
      grant_skips[e] = 0;
      grant_pairs[e] = 0;
      grant_late[e] = 0;
      grant_late_after_slice[e] = 0;
      grant_wrong[e] = 0;
      grant_lead_min[e] = 1000;
    end
  endfunction

  function automatic void grant_report(input string what);
    for (int e = 0; e < 2; e++) begin
      $display("%s eye %0d: %0d row pairs issued, %0d skipped, %0d issued at a lead of 0 or less (%0d of them right after a late slice start), smallest lead %0d, %0d without a grant",
               what, e, grant_pairs[e], grant_skips[e], grant_late[e], grant_late_after_slice[e],
               grant_lead_min[e], grant_wrong[e]);
      env.checks_done++;
      if (grant_leads && grant_cycle[e].size() > 2) begin
        env.check_fail($sformatf("%s eye %0d: %0d grants left without a row pair", what, e,
                                 grant_cycle[e].size()));
      end
      if (grant_wrong[e] != 0) begin
        env.check_fail($sformatf("%s eye %0d: %0d row pairs could not be matched with a grant", what,
                                 e, grant_wrong[e]));
      end
    end
  endfunction

  // Compare a held frame with the model of cfg and the frame's released
  // slots, beats of fill aside, and count the fill beats and the pixels that
  // differ.
  function automatic void en_frame_check(input string what, input int eye, input int frame,
                                         input ref_eye_t cfg, output int fills,
                                         output int misses);
    int unsigned seen[];
    int unsigned model[];
    bit prot[];
    int released;
    bit held = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    fills = 0;
    misses = 0;
    env.checks_done++;
    released = env.render_frame(eye, frame, cfg, model, prot);
    if (!held || seen.size() != model.size()) begin
      env.check_fail($sformatf("%s: frame %0d of eye %0d is not held", what, frame, eye));
      return;
    end
    for (int i = 0; i < seen.size(); i += 2) begin
      if (seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color) begin
        fills++;
        continue;
      end
      for (int k = 0; k < 2; k++) begin
        if (seen[i + k] != model[i + k]) begin
          misses++;
          if (misses <= 5) begin
            $display("  %s: eye %0d frame %0d pixel (%0d,%0d) seen 0x%08h, model 0x%08h", what, eye,
                     frame, (i + k) % env.shadow_cfg[eye].width,
                     (i + k) / env.shadow_cfg[eye].width, seen[i + k], model[i + k]);
          end
        end
      end
    end
    $display("%s: eye %0d frame %0d, %0d fill beats, %0d pixels differ from the model with %0d released slots",
             what, eye, frame, fills, misses, released);
    if (misses != 0) begin
      env.check_fail($sformatf("%s: %0d pixels of eye %0d frame %0d differ from the model", what,
                               misses, eye, frame));
    end
  endfunction

  // Two 64 x 64 eyes, each one magnified RGBA8 layer of context 0.
  task automatic en_light_setup();
    hmat_t h;
    panel_setup(EN_PANEL, EN_PANEL);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.fill_texture(RGBA8, EN_TEX0, 256, 64, 64, 0);
    env.fill_texture(RGBA8, EN_TEX1, 256, 64, 64, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h70), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(EN_TEX0), .pitch(256), .w(64), .h(64));
    layer_bind(0, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(EN_TEX1), .pitch(256), .w(64),
               .h(64));
    make_homography(h, 4.0, 0.8, 32.0, 32.0, 32.0, 32.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -4.0, 0.8, 32.0, 32.0, 32.0, 32.0);
    pose_write(.eye(RIGHT), .h(h));
    mem.set_latency(40, 80);
    sink_timing(173, 450, 1200);
  endtask

  // ---------------------------------------------------------------------------
  // eyes enabled again while the sinks scan a frame

  task automatic en_wait_line(input int line);
    while (!(iso_mid_frame(0) && iso_mid_frame(1) && sink0.line >= line && sink1.line >= line)) begin
      @(posedge clk);
    end
  endtask

  task automatic test_enable_mid_frame();
    ref_eye_t model[2];
    int partial[2];
    int fills;
    int misses;
    longint unsigned off_cycle;
    longint unsigned on_cycle;
    logic [31:0] ctrl_on = 32'h7;
    watchdog_cycles = 600_000;

    en_light_setup();
    run_frames(2);
    for (int e = 0; e < 2; e++) begin
      model[e] = env.active_cfg[e];
      en_frame_check("warm frame", e, 1, model[e], fills, misses);
      if (fills != 0) begin
        env.check_fail($sformatf("eye %0d: %0d fill beats in frame 1 before any enable change", e,
                                 fills));
      end
    end

    // clear both eye enables in the middle of a frame and set them again later in it
    en_wait_line(EN_OFF_LINE);
    env.reg_write(env.gaddr(G_CTRL), 32'h1);
    apb_flush();
    off_cycle = cycle;
    note($sformatf("eyes disabled at cycle %0d, sinks at lines %0d and %0d", off_cycle, sink0.line,
                   sink1.line));
    en_wait_line(EN_ON_LINE);
    partial[0] = int'(sink0.frames_done);
    partial[1] = int'(sink1.frames_done);
    grant_clear();
    grant_on = 1'b1;
    env.reg_write(env.gaddr(G_CTRL), ctrl_on);
    apb_flush();
    on_cycle = cycle;
    note($sformatf("eyes enabled at cycle %0d, sinks at lines %0d and %0d of frames %0d and %0d",
                   on_cycle, sink0.line, sink1.line, partial[0], partial[1]));
    env.checks_done++;
    if (!iso_mid_frame(0) || !iso_mid_frame(1)) begin
      env.check_fail("a sink was not in the middle of a frame when the eyes were enabled");
    end

    // The frame in flight may be filled anywhere, but every pixel sent must be right.
    iso_wait_frames(0, partial[0] + 1);
    iso_wait_frames(1, partial[1] + 1);
    for (int e = 0; e < 2; e++) begin
      en_frame_check("frame scanned across the enable", e, partial[e], model[e], fills, misses);
    end

    // skips are counted from the first frame that starts after the enable
    while (!(sink0.frames_started > partial[0] && sink1.frames_started > partial[1])) begin
      @(posedge clk);
    end
    grant_clear();
    iso_wait_frames(0, partial[0] + 3);
    iso_wait_frames(1, partial[1] + 3);
    grant_on = 1'b0;
    grant_report("after the enable");
    for (int e = 0; e < 2; e++) begin
      env.checks_done++;
      if (grant_skips[e] != 0) begin
        env.check_fail($sformatf("eye %0d skipped %0d row pairs in the frames after the enable", e,
                                 grant_skips[e]));
      end
      for (int f = partial[e] + 1; f <= partial[e] + 2; f++) begin
        en_frame_check("frame after the enable", e, f, model[e], fills, misses);
        if (fills != 0) begin
          env.check_fail($sformatf("eye %0d frame %0d, which starts after the enable, has %0d fill beats",
                                   e, f, fills));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // row pair after a late slice start

  localparam int SETTLE_TRIALS = 3;
  localparam int SETTLE_FROM[SETTLE_TRIALS] = '{24, 22, 26};
  localparam int SETTLE_LINES[SETTLE_TRIALS] = '{12, 16, 20};

  // Eye 0 thrashes its two ways, so holding its reads stalls its display
  // across a slice start, and the row pair after that start is due late.
  task automatic test_grant_settle();
    hmat_t h;
    ref_eye_t model;
    int fills;
    int misses;
    longint unsigned line_time;
    watchdog_cycles = 900_000;

    panel_setup(EN_PANEL, EN_PANEL);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.fill_texture(RGBA8, EN_TEX0, 512, 128, 128, 0);
    env.fill_texture(RGBA8, EN_TEX1, 256, 48, 48, 0);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h70), .prot(NONSECURE), .out_cap(128), .mshr_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h71), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(EN_TEX0), .pitch(512), .w(128),
               .h(128));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(EN_TEX1), .pitch(256), .w(48), .h(48));
    make_homography(h, 3.0, 2.0, 32.0, 32.0, 64.0, 64.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -4.0, 0.7, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(RIGHT), .h(h));
    mem.set_latency(40, 80);
    sink_timing(173, 450, 1200);
    line_time = longint'(int'(real'(EN_PANEL / 2) * 256.0 / 173.0) + 1 + 450);

    grant_clear();
    grant_on = 1'b1;
    grant_leads = 1'b1;
    run_frames(2);
    model = env.active_cfg[0];

    for (int trial = 0; trial < SETTLE_TRIALS; trial++) begin
      int frame = frames_of(0);

      // hold eye 0's texture reads across the start of slice 2
      while (!(sink0.line >= SETTLE_FROM[trial] && iso_mid_frame(0))) begin
        @(posedge clk);
      end
      note($sformatf("trial %0d: eye 0's reads held at line %0d for %0d line times of %0d cycles",
                     trial, sink0.line, SETTLE_LINES[trial], line_time));
      slr_tb_mem_pkg::add_hold_range(EN_TEX0, EN_TEX0 + 512 * 129 - 1);
      wait_cycles(SETTLE_LINES[trial] * int'(line_time));
      slr_tb_mem_pkg::release_holds();
      iso_wait_frames(0, frame + 2);
      en_frame_check($sformatf("trial %0d stalled frame", trial), 0, frame, model, fills, misses);
      en_frame_check($sformatf("trial %0d next frame", trial), 0, frame + 1, model, fills, misses);
      env.checks_done++;
      if (fills != 0) begin
        env.check_fail($sformatf("trial %0d: %0d fill beats in the frame after the stall", trial,
                                 fills));
      end
    end
    grant_on = 1'b0;
    grant_report("stalls across slice starts");
    grant_leads = 1'b0;
    env.checks_done++;
    if (grant_late_after_slice[0] == 0) begin
      env.target_miss("case_not_reached",
                      "no row pair after a late slice start was granted at a lead of 0 or less, so the case was not reached");
    end
  endtask

  // ---------------------------------------------------------------------------
  // writeback tile request waiting at an owner change

  localparam int TW_CTX = 5;
  localparam bit [7:0] TW_SID = 8'h5A;
  localparam int TW_TRIALS = 6;
  localparam int TW_DELAY[TW_TRIALS] = '{0, 150, 400, 700, 1100, 1600};
  localparam int TW_MESH_LAT_MIN = 1500;
  localparam int TW_MESH_LAT_MAX = 2000;
  localparam int TW_GRACE = 64;

  bit              tw_on = 1'b0;
  longint unsigned tw_change = 0;
  longint unsigned tw_lo = 0;
  longint unsigned tw_hi = 0;
  int              tw_after = 0;
  int              tw_late = 0;
  int              tw_other_sid = 0;
  longint unsigned tw_worst = 0;

  // reads of the old mesh after the owner change
  always @(posedge clk) begin
    if (rst_n && tw_on && arvalid && arready && araddr >= tw_lo && araddr <= tw_hi) begin
      if (int'(aruser) != int'(TW_SID) && int'(aruser) != 8'h41 && int'(aruser) != 8'h42) begin
        tw_other_sid++;
      end
      if (tw_change != 0 && int'(aruser) == int'(TW_SID)) begin
        tw_after++;
        if (cycle - tw_change > tw_worst) tw_worst = cycle - tw_change;
        if (cycle > tw_change + TW_GRACE) begin
          tw_late++;
          if (tw_late <= 5) begin
            $display("  job read of the cleared mesh at 0x%010h, %0d cycles after the owner change",
                     araddr, cycle - tw_change);
          end
        end
      end
    end
  end

  // Layer 1 of eye 0 is in mesh mode and changes hands between contexts 1
  // and 2 while context 5 writes eye 0 back. Vertex reads take 1500 to 2000
  // cycles, so the job's next tile request waits behind the current one.
  task automatic test_owner_change_tile_wait();
    hmat_t h;
    real scale[3] = '{1.0, 1.0, 1.0};
    real dx[3] = '{3.0, 2.0, 1.0};
    real dy[3] = '{-2.0, -1.0, 0.0};
    longint unsigned mesh_bytes = longint'(EN_PANEL / 16 + 1) * (EN_PANEL / 16 + 1) * 32;
    int pitch;
    watchdog_cycles = 3_000_000;

    panel_setup(EN_PANEL, EN_PANEL);
    pitch = weak_pitch(LEFT, FULL);
    env.bg_color(LEFT, pix_word(60, 30, 90));
    env.fill_texture(RGBA8, REV_TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, REV_TEX1, 384, 80, 80, 1);
    env.fill_texture(RGBA8, REV_TEX2, 384, 80, 80, 3);
    mesh_reference_barrel(REV_MESH1, EN_PANEL, EN_PANEL);
    mesh_barrel(REV_MESH2, EN_PANEL, EN_PANEL, -0.1, scale, dx, dy);
    mem.add_read_latency(REV_MESH1, REV_MESH1 + mesh_bytes - 1, TW_MESH_LAT_MIN, TW_MESH_LAT_MAX);
    mem.add_read_latency(REV_MESH2, REV_MESH2 + mesh_bytes - 1, TW_MESH_LAT_MIN, TW_MESH_LAT_MAX);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h40), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h41), .prot(NONSECURE), .out_cap(48));
    ctx_open(2, .ways(8'b0011_0000), .sid(8'h42), .prot(NONSECURE), .out_cap(48));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REV_TEX0), .pitch(384), .w(80),
               .h(80), .warp(HOMOGRAPHY));
    make_homography(h, 3.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(REV_TEX1), .pitch(384), .w(80),
               .h(80), .mesh(REV_MESH1), .warp(MESH), .border(32'h8020_4060));
    make_homography(h, -5.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(4), .y0(2), .x1(60), .y1(62));
    ctx_open(TW_CTX, .weight(1), .ways(8'b1100_0000), .sid(TW_SID), .prot(NONSECURE),
             .best_effort(1'b1), .out_cap(32));
    env.ring_setup(TW_CTX, REV_RING + 40'h1_0000 * TW_CTX, 3);
    sink_timing(173, 700, 3000);
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    for (int trial = 0; trial < TW_TRIALS; trial++) begin
      int old_owner = (trial % 2 == 0) ? 1 : 2;
      int new_owner = 3 - old_owner;
      longint unsigned old_mesh = (old_owner == 1) ? REV_MESH1 : REV_MESH2;
      longint unsigned new_tex = (new_owner == 2) ? REV_TEX2 : REV_TEX1;
      longint unsigned new_mesh = (new_owner == 2) ? REV_MESH2 : REV_MESH1;
      longint unsigned dst = REV_DST + 40'h10_0000 * trial;
      int late_before = tw_late;
      logic [31:0] cons;
      bit done = 1'b0;
      string what = $sformatf("trial %0d (ctx %0d to ctx %0d, %0d cycles after the job's 2nd vertex response)",
                              trial, old_owner, new_owner, TW_DELAY[trial]);

      // start the job and watch its reads of the old mesh
      rev_watch(int'(TW_SID), old_mesh, old_mesh + mesh_bytes - 1);
      tw_lo = old_mesh;
      tw_hi = old_mesh + mesh_bytes - 1;
      tw_change = 0;
      tw_after = 0;
      tw_worst = 0;
      tw_on = 1'b1;
      wb_submit(TW_CTX, LEFT, FULL, RGBA8, dst, pitch, 16'h80 + trial);
      apb_flush();
      for (int n = 0; n < 100_000 && rev_watch_answered < 2; n++) begin
        @(posedge clk);
      end
      env.checks_done++;
      if (rev_watch_answered < 2) begin
        env.check_fail($sformatf("%s: the job's vertex reads were not answered", what));
        break;
      end

      // change the owner while the next tile's request waits
      wait_cycles(TW_DELAY[trial]);
      env.slot_owner_reg &= ~(32'hF << 4);
      env.slot_owner_reg |= (32'h8 | 32'(new_owner)) << 4;
      apb.write(env.gaddr(G_SLOT_OWNER), env.slot_owner_reg, 4'hF, APB_PRIV_SECURE);
      tw_change = apb.last_done_cycle;
      env.shadow_cfg[0].layer[1] = iso_cleared(env.shadow_cfg[0].layer[1]);
      env.active_cfg[0].layer[1] = iso_cleared(env.active_cfg[0].layer[1]);
      env.shadow_cfg[0].layer[1].owner_ctx = new_owner;
      env.active_cfg[0].layer[1].owner_ctx = new_owner;
      note($sformatf("%s: owner changed at cycle %0d with %0d of %0d job vertex reads answered",
                     what, tw_change, rev_watch_answered, rev_watch_issued));

      // wait for the job
      for (int poll = 0; poll < 200 && !done; poll++) begin
        wait_cycles(1_000);
        reg_read(env.caddr(TW_CTX, C_RING_CONS), cons);
        done = (cons[15:0] == 16'(trial + 1));
      end
      tw_on = 1'b0;
      $display("%s: %0d job reads of the old mesh after the change, the last %0d cycles after it, %0d later than %0d cycles",
               what, tw_after, tw_worst, tw_late - late_before, TW_GRACE);
      env.checks_done++;
      if (!done) begin
        env.check_fail($sformatf("%s: the job did not complete", what));
        break;
      end
      if (tw_late != late_before) begin
        env.target_miss("cleared_read", $sformatf("%s: the job read the cleared layer's mesh %0d times after the change",
                                                  what, tw_late - late_before));
      end
      for (int c = 0; c <= 2; c++) begin
        rev_no_fault(c, what);
      end
      rev_no_fault(TW_CTX, what);

      // the new owner binds its mesh, and the display shows it
      layer_bind(new_owner, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(new_tex), .pitch(384),
                 .w(80), .h(80), .mesh(new_mesh), .warp(MESH), .border(32'h8020_4060));
      run_frames(3);
      check_frame(.eye(LEFT), .tol_lsb(TOL));
    end
    env.checks_done++;
    $display("reads of the watched meshes with a stream ID of neither owner nor the job: %0d",
             tw_other_sid);
    if (tw_other_sid != 0) begin
      env.check_fail($sformatf("%0d reads of a mesh carried a stream ID of neither its owner nor the job",
                               tw_other_sid));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dispatch

  task automatic run_enable_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_enable_mid_frame": test_enable_mid_frame();
      "top_grant_settle": test_grant_settle();
      "top_owner_change_tile_wait": test_owner_change_tile_wait();
      default: found = 1'b0;
    endcase
  endtask
