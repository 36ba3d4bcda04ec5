// Engine stop and slow-context tests

  localparam longint unsigned STALL_TEX = 40'h82_0000_0000;
  localparam longint unsigned STALL_MESH = 40'h83_0000_0000;
  localparam longint unsigned STALL_RINGS = 40'h71_0000_0000;
  localparam longint unsigned STALL_WB = 40'h91_0000_0000;
  localparam int STALL_QUIET = 20_000;
  localparam int STALL_BT709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};

  localparam int unsigned STALL_FILL[8] = '{
    32'hFF20_40C0, 32'hFF40_C020, 32'hFFC0_2040, 32'hFF80_8010,
    32'hFF10_8080, 32'hFF80_1080, 32'hFF60_6060, 32'hFF30_A0F0
  };

  // ---------------------------------------------------------------------------
  // writeback jobs and their write responses

  typedef struct {
    int              ctx;
    eye_e            eye;
    scale_e          scale;
    tex_fmt_e        fmt;
    longint unsigned dst;
    longint unsigned hi;
    int              pitch;
    int              index;
    int              aws;
    int              bs;
    int              berrs;
    bit              done;
    longint unsigned done_cycle;
  } stall_job_t;

  stall_job_t stall_jobs[$];
  int         stall_aw_job[16][$];

  function automatic int stall_job_of(longint unsigned addr);
    foreach (stall_jobs[j]) begin
      if (addr >= stall_jobs[j].dst && addr + 63 <= stall_jobs[j].hi) begin
        return j;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int j;
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        stall_aw_job[i].delete();
      end
    end else begin
      if (awvalid && awready) begin
        j = stall_job_of(awaddr);
        stall_aw_job[awid].push_back(j);
        if (j >= 0) begin
          stall_jobs[j].aws++;
        end
      end
      if (bvalid && bready && stall_aw_job[bid].size() != 0) begin
        j = stall_aw_job[bid].pop_front();
        if (j >= 0) begin
          stall_jobs[j].bs++;
          if (bresp != 2'b00) begin
            stall_jobs[j].berrs++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // stop watchdog

  bit              stall_watch = 1'b0;
  longint unsigned stall_last_move = 0;

  function automatic void stall_report_stop();
    $display("ERROR stop: no beat, read or write has moved on any port since cycle %0d",
             stall_last_move);
    for (int e = 0; e < 2; e++) begin
      $display("  output %0d: %0d frames done, line %0d beat %0d of frame %0d, %0d underrun beats", e,
               (e == 0) ? sink0.frames_done : sink1.frames_done, (e == 0) ? sink0.line : sink1.line,
               (e == 0) ? sink0.beat : sink1.beat,
               (e == 0) ? sink0.frames_started : sink1.frames_started, underrun_beats_of(e));
    end
    $display("  reads outstanding %0d, writes outstanding %0d", mem.outstanding_reads(),
             mem.outstanding_writes());
    foreach (stall_jobs[j]) begin
      $display("  job %0d of ctx %0d (eye %0d, scale 1/%0d): %s, %0d write bursts, %0d responses", j,
               stall_jobs[j].ctx, stall_jobs[j].eye, 1 << stall_jobs[j].scale,
               stall_jobs[j].done ? "done" : "not done", stall_jobs[j].aws, stall_jobs[j].bs);
    end
    $display("TEST FAILED %s (engine stopped at cycle %0d)", test_name, stall_last_move);
    $fatal(1, "engine stopped");
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !stall_watch) begin
      stall_last_move <= cycle;
    end else if ((disp_tvalid & disp_tready) != '0 || (arvalid && arready) || (rvalid && rready) ||
                 (awvalid && awready) || (wvalid && wready) || (bvalid && bready)) begin
      stall_last_move <= cycle;
    end else if (cycle - stall_last_move == STALL_QUIET) begin
      stall_report_stop();
    end
  end

  // ---------------------------------------------------------------------------
  // expected frames

  // configuration of each eye at the start, and the frames checked so far
  ref_eye_t    stall_cfg[2];
  int          stall_next[2] = '{0, 0};
  string       stall_fills[2] = '{"", ""};

  // Show the layers of a mask in a fill colour, one layer at a time being
  // impossible in the model's own terms, by giving each of them a context
  // that owns no layer of the eye, halted, with that fill colour.
  function automatic ref_eye_t stall_variant(input ref_eye_t cfg, input int mask,
                                             input int fill_ctx);
    ref_eye_t alt = cfg;
    bit [7:0] used = '0;
    int spare = 0;
    for (int l = 0; l < 4; l++) begin
      if (cfg.layer[l].owner_valid) used[cfg.layer[l].owner_ctx & 7] = 1'b1;
    end
    for (int l = 0; l < 4; l++) begin
      if (!mask[l]) continue;
      while (spare < 8 && used[spare]) spare++;
      if (spare == 8) begin
        env.check_fail("no spare context index to show a layer in its fill colour");
        return alt;
      end
      alt.ctx_fill[spare] = cfg.ctx_fill[(fill_ctx < 0) ? (cfg.layer[l].owner_ctx & 7) : fill_ctx];
      alt.ctx_halted[spare] = 1'b1;
      alt.layer[l].owner_ctx = spare;
      used[spare] = 1'b1;
    end
    return alt;
  endfunction

  function automatic int stall_layer_mask(input ref_eye_t cfg);
    int mask = 0;
    for (int l = 0; l < 4; l++) begin
      if (cfg.layer[l].owner_valid && cfg.layer[l].enable) mask |= 1 << l;
    end
    return mask;
  endfunction

  // Compare a writeback image exactly with the model. A writeback job has no
  // scan deadline, so no layer may show its owner's fill colour. Pixels equal
  // to the model with layers in fill colours are reported as a miss under
  // wb_fill, and any other difference or a written guard word fails the test.
  // Returns the pixels that differ from the model, and the guard words written.
  function automatic int stall_check_wb(input string what, input ref_eye_t cfg, input int scale,
                                        input int fmt, input int ctx, input longint unsigned dst,
                                        input int pitch);
    int width = cfg.width >> scale;
    int height = cfg.height >> scale;
    int layers = stall_layer_mask(cfg);
    int unsigned alt[$][];
    int unsigned words[];
    bit prot[];
    int mismatches = 0;
    int filled = 0;
    int guards = 0;

    // render the model, then each set of layers in fill colours
    for (int m = 0; m < 16; m++) begin
      if ((m & ~layers) != 0) continue;
      env.render_wb(stall_variant(cfg, m, -1), scale, fmt, ctx, words, prot);
      alt.push_back(words);
    end

    // sort every pixel into exact, filled or wrong
    for (int y = 0; y <= height; y++) begin
      for (int x = 0; x < pitch / 4; x++) begin
        int unsigned seen = slr_tb_mem_pkg::read32(dst + longint'(y) * pitch + 4 * x);
        int i = y * width + x;
        bit is_fill = 1'b0;
        if (y == height || x >= width) begin
          if (seen != WB_GUARD) guards++;
          continue;
        end
        if (seen == alt[0][i]) continue;
        for (int a = 1; a < alt.size(); a++) begin
          if (seen == alt[a][i]) is_fill = 1'b1;
        end
        if (is_fill) begin
          filled++;
          if (filled <= 3) begin
            $display("  %s (%0d,%0d): 0x%08h, a fill colour in place of model 0x%08h", what, x,
                     y, seen, alt[0][i]);
          end
        end else begin
          mismatches++;
          if (mismatches <= 5) begin
            $display("  %s (%0d,%0d): 0x%08h, model 0x%08h", what, x, y, seen, alt[0][i]);
          end
        end
      end
    end

    // report
    env.checks_done++;
    note($sformatf("%s: %0dx%0d image, %0d pixels equal the model, %0d show a fill colour, %0d differ otherwise, %0d guard words written",
                   what, width, height, width * height - filled - mismatches, filled, mismatches,
                   guards));
    if (filled != 0) begin
      env.target_miss("wb_fill", $sformatf("%s: %0d of %0d pixels show one or more layers in a fill colour",
                                           what, filled, width * height));
    end
    if (mismatches != 0 || guards != 0) begin
      env.check_fail($sformatf("%s: %0d pixels equal neither the model nor a fill colour, %0d guard words written",
                               what, mismatches, guards));
    end
    return filled + mismatches + guards;
  endfunction

  // Compare one held frame with the model and its released slots, beats of
  // underrun fill aside. Returns the fill beats.
  function automatic int stall_check_frame(input int eye, input int frame, input bit underrun_ok);
    int unsigned seen[];
    int unsigned normal_pix[];
    int unsigned release_pix[];
    bit prot[];
    int count = stall_cfg[eye].width * stall_cfg[eye].height;
    int slots;
    int mismatches = 0;
    int fill_beats = 0;
    int fill_pixels = 0;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);

    env.checks_done++;
    if (!got || seen.size() != count) begin
      env.check_fail($sformatf("eye %0d frame %0d is not held by the sink", eye, frame));
      return 0;
    end
    env.render(eye, stall_cfg[eye], normal_pix, prot);
    slots = env.render_frame(eye, frame, stall_cfg[eye], release_pix, prot);
    for (int i = 0; i < count; i++) begin
      if (i % 2 == 0 && seen[i] == env.underrun_color && seen[i+1] == env.underrun_color &&
          release_pix[i] != env.underrun_color) begin
        fill_beats++;
        i++;
        continue;
      end
      if (seen[i] == release_pix[i]) begin
        fill_pixels += (release_pix[i] != normal_pix[i]);
        continue;
      end
      mismatches++;
      if (mismatches <= 5) begin
        $display("  eye %0d frame %0d pixel (%0d,%0d): 0x%08h, model 0x%08h, with releases 0x%08h",
                 eye, frame, i % stall_cfg[eye].width, i / stall_cfg[eye].width, seen[i],
                 normal_pix[i], release_pix[i]);
      end
    end
    note($sformatf("eye %0d frame %0d: %0d underrun beats of %0d, %0d released slots changing %0d pixels, %0d differ",
                   eye, frame, fill_beats, count / 2, slots, fill_pixels, mismatches));
    if (mismatches != 0) begin
      env.check_fail($sformatf("eye %0d frame %0d: %0d pixels differ from the model with its released slots",
                               eye, frame, mismatches));
    end
    if (fill_beats != 0 && !underrun_ok) begin
      env.check_fail($sformatf("eye %0d frame %0d: %0d underrun beats", eye, frame, fill_beats));
    end
    return fill_beats;
  endfunction

  // Check every frame that has ended since the last call. The sinks hold the
  // last four frames.
  function automatic void stall_service(input bit underrun_ok[2]);
    for (int e = 0; e < 2; e++) begin
      if (frames_of(e) - stall_next[e] > 4) begin
        env.check_fail($sformatf("eye %0d frames %0d to %0d ended before they were checked", e,
                                 stall_next[e], frames_of(e) - 5));
        stall_next[e] = frames_of(e) - 4;
      end
      while (stall_next[e] < frames_of(e)) begin
        int beats = stall_check_frame(e, stall_next[e], underrun_ok[e]);
        stall_fills[e] = {stall_fills[e], $sformatf(" %0d", beats)};
        stall_next[e]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // setup

  function automatic longint unsigned stall_surface(input int slot);
    return STALL_TEX + longint'(slot) * 64'h100_0000;
  endfunction

  // Bind one layer over its own surface and pose it over a rectangle.
  task automatic stall_layer(input int ctx, input eye_e eye, input int layer, input tex_fmt_e fmt,
                             input int w, input int h, input real angle, input real scale,
                             input int x0, input int y0, input int x1, input int y1,
                             input bit mesh, input int style = 0, input real gx = 0.0,
                             input real gy = 0.0);
    hmat_t hm;
    real one[3] = '{1.0, 1.0, 1.0};
    real zero[3] = '{0.0, 0.0, 0.0};
    int slot = 4 * eye + layer;
    longint unsigned base = stall_surface(slot);
    longint unsigned chroma = base + 64'h80_0000;
    longint unsigned mesh_base = STALL_MESH + longint'(slot) * 64'h1_0000;
    int pitch = ((((fmt == YUV420) ? 2 * w + 4 : 4 * w) + 63) / 64) * 64;

    if (fmt == YUV420) begin
      yuv_fill(base, chroma, pitch, w, h);
    end else begin
      env.fill_texture(fmt, base, pitch, w, h, style);
    end
    if (mesh) begin
      mesh_barrel(mesh_base, env.shadow_cfg[eye].width, env.shadow_cfg[eye].height, 0.05, one,
                  zero, zero);
    end
    layer_bind(ctx, .eye(eye), .layer(layer), .fmt(fmt), .base(base), .pitch(pitch), .w(w),
               .h(h), .mesh(mesh ? mesh_base : 0), .warp(mesh ? MESH : HOMOGRAPHY),
               .chroma((fmt == YUV420) ? chroma : 0), .border(32'h8020_4060 + 32'(slot)));
    make_homography(hm, angle, scale, (x0 + x1) / 2.0, (y0 + y1) / 2.0, w / 2.0, h / 2.0, gx, gy);
    pose_write(.eye(eye), .h(hm), .layer(layer), .x0(x0), .y0(y0), .x1(x1), .y1(y1));
  endtask

  // job context with a ring of eight entries and its JOB_DONE interrupt
  task automatic stall_ring(input int ctx);
    env.ring_setup(ctx, STALL_RINGS + longint'(ctx) * 4096, 3);
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h1);
  endtask

  // Fill the destination and the rows up to the end of its last tile row
  // with guard words, then queue the job.
  task automatic stall_submit(input int ctx, input eye_e eye, input scale_e scale,
                              input tex_fmt_e fmt);
    stall_job_t job;
    int width = env.shadow_cfg[eye].width >> scale;
    int height = env.shadow_cfg[eye].height >> scale;
    int rows = ((height + 15) / 16) * 16;
    int unsigned words[];
    bit prot[];

    job.ctx = ctx;
    job.eye = eye;
    job.scale = scale;
    job.fmt = fmt;
    job.dst = STALL_WB + longint'(stall_jobs.size()) * 64'h10_0000;
    job.pitch = ((4 * width + 63) / 64) * 64;
    job.hi = job.dst + longint'(job.pitch) * rows - 1;
    job.aws = 0;
    job.bs = 0;
    job.berrs = 0;
    job.done = 1'b0;
    job.done_cycle = 0;
    for (int y = 0; y <= rows; y++) begin
      for (int x = 0; x < job.pitch / 4; x++) begin
        slr_tb_mem_pkg::write32(job.dst + longint'(y) * job.pitch + 4 * x, WB_GUARD);
      end
    end
    env.render_wb(env.active_cfg[eye], scale, fmt, ctx, words, prot);
    env.wb_watch(job.dst, job.pitch, width, height, fmt, prot);
    job_submit(ctx, .kind(WRITEBACK), .dst(job.dst), .scale(scale), .eye(eye), .fmt(fmt),
               .pitch(job.pitch), .tag(16'h300 + stall_jobs.size()));
    env.wr_ranges[env.wr_ranges.size() - 1].hi = job.hi;
    job.index = env.ring_prod[ctx];
    stall_jobs.push_back(job);
  endtask

  // Read the consumer index of every context with a job outstanding, and
  // check each job that has completed since the last poll.
  task automatic stall_poll_jobs();
    for (int c = 0; c < 8; c++) begin
      logic [31:0] cons;
      logic [31:0] status;
      int pending = 0;
      bit newly = 1'b0;
      foreach (stall_jobs[j]) begin
        if (stall_jobs[j].ctx == c && !stall_jobs[j].done) pending++;
      end
      if (pending == 0) continue;
      reg_read(env.caddr(c, C_RING_CONS), cons);
      foreach (stall_jobs[j]) begin
        stall_job_t job = stall_jobs[j];
        int width = env.active_cfg[job.eye].width >> job.scale;
        int height = env.active_cfg[job.eye].height >> job.scale;
        string what = $sformatf("job %0d of ctx %0d (eye %0d, scale 1/%0d)", j, c, job.eye,
                                1 << job.scale);
        if (job.ctx != c || job.done || int'(cons[15:0]) < job.index) continue;
        stall_jobs[j].done = 1'b1;
        stall_jobs[j].done_cycle = cycle;
        newly = 1'b1;
        env.checks_done++;
        if (job.aws < ((width + 15) / 16) * height || job.bs != job.aws || job.berrs != 0) begin
          env.check_fail($sformatf("%s completed with %0d write bursts, %0d responses, %0d errors",
                                   what, job.aws, job.bs, job.berrs));
        end
        note($sformatf("%s done by cycle %0d, %0d write bursts answered", what, cycle, job.aws));
        void'(stall_check_wb(what, env.active_cfg[job.eye], job.scale, job.fmt, c, job.dst,
                             job.pitch));
      end
      if (newly) begin
        reg_read(env.caddr(c, C_IRQ_STATUS), status);
        env.checks_done++;
        if (!status[0] || ctx_irq[c] !== 1'b1) begin
          env.check_fail($sformatf("ctx %0d: RING_CONS advanced to %0d with C_IRQ_STATUS 0x%0h and o_ctx_irq %b",
                                   c, cons[15:0], status, ctx_irq[c]));
        end
        env.reg_write(env.caddr(c, C_IRQ_STATUS), 32'h1);
      end
    end
  endtask

  function automatic bit stall_jobs_done();
    foreach (stall_jobs[j]) begin
      if (!stall_jobs[j].done) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run with the stop watchdog on, checking every frame and job, until every
  // job has completed, the run is past the cycle where the engine stopped
  // before, and both outputs have sent the given frames beyond that point.
  task automatic stall_run(input longint unsigned past_cycle, input int more_frames);
    bit underrun_ok[2] = '{1'b1, 1'b1};
    int target[2] = '{-1, -1};
    stall_watch = 1'b1;
    do begin
      wait_cycles(1000);
      stall_service(underrun_ok);
      stall_poll_jobs();
      if (target[0] < 0 && cycle >= past_cycle && stall_jobs_done()) begin
        target[0] = frames_of(0) + more_frames;
        target[1] = frames_of(1) + more_frames;
        note($sformatf("every job done and past cycle %0d, now %0d more frames", past_cycle,
                       more_frames));
      end
    end while (target[0] < 0 || frames_of(0) < target[0] || frames_of(1) < target[1]);
    stall_service(underrun_ok);
    stall_watch = 1'b0;
    note($sformatf("underrun beats of each frame: output 0%s, output 1%s", stall_fills[0],
                   stall_fills[1]));
  endtask

  // Start both eyes and wait until the first beat has gone out, so that the
  // bindings and poses are taken. With early set, wait only for the pose
  // commits to be taken.
  task automatic stall_start(input bit early = 1'b0);
    longint unsigned beats[2] = '{sink0.beats, sink1.beats};
    for (int e = 0; e < 2; e++) begin
      stall_cfg[e] = env.active_cfg[e];
      stall_next[e] = frames_of(e);
      stall_fills[e] = "";
    end
    engine_start(2'b11);
    apb_flush();
    if (early || stall_arg("STALL_EARLY", 0) != 0) begin
      logic [31:0] pending;
      do begin
        wait_cycles(20);
        reg_read(env.gaddr(G_POSE_COMMIT), pending);
      end while (pending[1:0] != 2'b00);
      note("pose commits taken");
      return;
    end
    while (sink0.beats == beats[0] || sink1.beats == beats[1]) begin
      @(posedge clk);
    end
    note("first beats out, commits taken");
  endtask

  function automatic int stall_arg(input string name, input int value);
    int given;
    if ($value$plusargs({name, "=%d"}, given)) begin
      note($sformatf("%s set to %0d", name, given));
      return given;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // case A: real-time pass in the compare stage on ways pinned by best-effort passes

  // Writeback jobs of contexts 4 to 7 and 0, one to three each. Set 0 spreads
  // them over both eyes, set 1 gives contexts 0 and 5 three jobs each, mostly
  // of eye 1, whose large layer they then read together, and set 2 gives
  // every context but one job of eye 1 only.
  task automatic stall_jobs_a(input int set);
    if (set == 0) begin
      stall_submit(4, LEFT, QUARTER, RGBA8);
      stall_submit(4, RIGHT, EIGHTH, RGB10A2);
      stall_submit(5, RIGHT, QUARTER, RGBA8);
      stall_submit(5, LEFT, EIGHTH, RGBA8);
      stall_submit(5, RIGHT, EIGHTH, RGB10A2);
      stall_submit(6, RIGHT, QUARTER, RGB10A2);
      stall_submit(7, LEFT, EIGHTH, RGBA8);
      stall_submit(7, RIGHT, QUARTER, RGBA8);
      stall_submit(0, RIGHT, EIGHTH, RGBA8);
    end else if (set == 2) begin
      stall_submit(0, RIGHT, EIGHTH, RGBA8);
      stall_submit(0, RIGHT, QUARTER, RGB10A2);
      stall_submit(0, RIGHT, EIGHTH, RGBA8);
      stall_submit(5, RIGHT, QUARTER, RGBA8);
      stall_submit(5, RIGHT, EIGHTH, RGB10A2);
      stall_submit(5, RIGHT, QUARTER, RGBA8);
      stall_submit(4, RIGHT, EIGHTH, RGB10A2);
      stall_submit(4, LEFT, QUARTER, RGBA8);
      stall_submit(6, RIGHT, QUARTER, RGB10A2);
      stall_submit(6, RIGHT, EIGHTH, RGBA8);
      stall_submit(7, RIGHT, EIGHTH, RGBA8);
      stall_submit(7, RIGHT, QUARTER, RGBA8);
    end else begin
      stall_submit(0, RIGHT, EIGHTH, RGBA8);
      stall_submit(0, RIGHT, QUARTER, RGB10A2);
      stall_submit(0, LEFT, EIGHTH, RGBA8);
      stall_submit(5, RIGHT, QUARTER, RGBA8);
      stall_submit(5, RIGHT, EIGHTH, RGB10A2);
      stall_submit(5, LEFT, QUARTER, RGBA8);
      stall_submit(4, LEFT, QUARTER, RGBA8);
      stall_submit(4, RIGHT, EIGHTH, RGB10A2);
      stall_submit(6, RIGHT, QUARTER, RGB10A2);
      stall_submit(7, LEFT, EIGHTH, RGBA8);
      stall_submit(7, RIGHT, QUARTER, RGBA8);
    end
  endtask

  task automatic test_stall_rt_compare();
    watchdog_cycles = 1_500_000;
    mem.rng_state = 32'(stall_arg("STALL_MEM_SEED", 32'h1234_5678));
    mem.set_latency(stall_arg("STALL_LAT_MIN", 150), stall_arg("STALL_LAT_MAX", 450));

    panel_setup(64, 48, 1'b1);
    env.reg_write(env.gaddr(G_CYCLES_PER_US), 24);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.yuv_setup(STALL_BT709, 64, 512, 1'b0, 1'b0);

    ctx_open(0, .ways(8'hA9), .sid(8'h40), .out_cap(stall_arg("STALL_OUT_CAP", 7)),
             .mshr_cap(stall_arg("STALL_MSHR_CAP", 98)), .fill(STALL_FILL[0]));
    ctx_open(1, .ways(8'h9C), .sid(8'h41), .fill(STALL_FILL[1]));
    ctx_open(2, .ways(8'hD9), .sid(8'h42), .fill(STALL_FILL[2]));
    ctx_open(3, .ways(8'h71), .sid(8'h43), .fill(STALL_FILL[3]));
    ctx_open(4, .ways(8'h14), .sid(8'h44), .best_effort(1'b1), .fill(STALL_FILL[4]));
    ctx_open(5, .ways(8'hA1), .sid(8'h45), .best_effort(1'b1), .fill(STALL_FILL[5]));
    ctx_open(6, .ways(8'h93), .sid(8'h46), .best_effort(1'b1), .fill(STALL_FILL[6]));
    ctx_open(7, .ways(8'hA4), .sid(8'h47), .best_effort(1'b1), .fill(STALL_FILL[7]));
    for (int c = 4; c < 8; c++) begin
      stall_ring(c);
    end
    stall_ring(0);

    // eye 1: one large minified layer; eye 0: four small ones
    stall_layer(0, RIGHT, 0, RGB10A2, 142, 154, real'(stall_arg("STALL_ANGLE", 6)),
                real'(stall_arg("STALL_MIN_X10", 28)) / 10.0, 0, 0, 64, 48, 1'b1);
    stall_layer(2, LEFT, 0, RGB10A2, 40, 36, -5.0, 1.3, 2, 2, 34, 30, 1'b1);
    stall_layer(0, LEFT, 1, YUV420, 45, 37, 4.0, 1.1, 18, 8, 58, 40, 1'b0, 0);
    stall_layer(3, LEFT, 2, YUV420, 33, 29, -8.0, 1.2, 6, 22, 46, 46, 1'b0, 0);
    stall_layer(0, LEFT, 3, RGB10A2, 30, 30, 10.0, 1.4, 30, 2, 62, 30, 1'b1, 1);
    sink_timing(stall_arg("STALL_RATE", 173), stall_arg("STALL_HBLANK", 96),
                stall_arg("STALL_VBLANK", 288));

    stall_start();
    stall_jobs_a(stall_arg("STALL_JOBSET", 1));
    stall_run(60_000, 3);
  endtask

  // second run of case A: small real-time MSHR caps, every layer in mesh mode
  task automatic test_stall_rt_compare_caps();
    watchdog_cycles = 1_500_000;
    mem.rng_state = 32'(stall_arg("STALL_MEM_SEED", 32'h2468_ACE1));
    mem.set_latency(stall_arg("STALL_LAT_MIN", 150), stall_arg("STALL_LAT_MAX", 450));

    panel_setup(64, 48, 1'b1);
    env.reg_write(env.gaddr(G_CYCLES_PER_US), 24);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));

    ctx_open(0, .ways(8'hA9), .sid(8'h40), .out_cap(51), .mshr_cap(5), .fill(STALL_FILL[0]));
    ctx_open(1, .ways(8'h5A), .sid(8'h41), .out_cap(64), .mshr_cap(9), .fill(STALL_FILL[1]));
    ctx_open(2, .ways(8'h29), .sid(8'h42), .out_cap(96), .mshr_cap(14), .fill(STALL_FILL[2]));
    ctx_open(3, .ways(8'hC3), .sid(8'h43), .mshr_cap(128), .fill(STALL_FILL[3]));
    ctx_open(4, .ways(8'h14), .sid(8'h44), .best_effort(1'b1), .fill(STALL_FILL[4]));
    ctx_open(5, .ways(8'hA1), .sid(8'h45), .best_effort(1'b1), .fill(STALL_FILL[5]));
    ctx_open(6, .ways(8'h93), .sid(8'h46), .best_effort(1'b1), .fill(STALL_FILL[6]));
    ctx_open(7, .ways(8'hA4), .sid(8'h47), .best_effort(1'b1), .fill(STALL_FILL[7]));
    for (int c = 4; c < 8; c++) begin
      stall_ring(c);
    end
    stall_ring(0);

    stall_layer(2, RIGHT, 0, RGB10A2, 142, 154, real'(stall_arg("STALL_ANGLE", 6)),
                real'(stall_arg("STALL_MIN_X10", 28)) / 10.0, 0, 0, 64, 48, 1'b1);
    stall_layer(0, RIGHT, 1, RGBA8, 80, 64, -4.0, 2.0, 8, 8, 56, 40, 1'b1, 1);
    stall_layer(1, LEFT, 0, RGBA8, 120, 100, 3.0, 2.2, 0, 0, 64, 48, 1'b1);
    stall_layer(3, LEFT, 1, RGB10A2, 60, 50, -7.0, 1.6, 4, 10, 44, 44, 1'b1, 1);
    stall_layer(0, LEFT, 2, RGBA8, 50, 40, 9.0, 1.5, 28, 4, 62, 36, 1'b1, 1);
    sink_timing(stall_arg("STALL_RATE", 173), stall_arg("STALL_HBLANK", 96),
                stall_arg("STALL_VBLANK", 288));

    stall_start();
    stall_jobs_a(stall_arg("STALL_JOBSET", 1));
    stall_run(80_000, 3);
  endtask

  // ---------------------------------------------------------------------------
  // case B: best-effort groups on shared two-way masks

  task automatic test_stall_be_pins();
    int be_max = stall_arg("STALL_BE_MSHR_MAX", 8);
    bit with_yuv = stall_arg("STALL_YUV", 1) != 0;
    watchdog_cycles = 1_500_000;
    mem.rng_state = 32'(stall_arg("STALL_MEM_SEED", 32'h1357_9BDF));
    mem.set_latency(stall_arg("STALL_LAT_MIN", 100), stall_arg("STALL_LAT_MAX", 500));

    panel_setup(64, 32);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.yuv_setup(STALL_BT709, 64, 512, 1'b0, 1'b0);
    env.reg_write(env.gaddr(G_BE_MSHR_MAX), 32'(be_max));

    ctx_open(0, .ways(8'h3F), .sid(8'h40), .fill(STALL_FILL[0]));
    for (int c = 4; c < 8; c++) begin
      ctx_open(c, .ways(8'hC0), .sid(8'h40 + 8'(c)), .best_effort(1'b1), .mshr_cap(c - 3),
               .fill(STALL_FILL[c]));
      stall_ring(c);
    end
    for (int e = 0; e < 2; e++) begin
      eye_e eye = eye_e'(e);
      real turn = (e == 0) ? 1.0 : -1.0;
      stall_layer(0, eye, 0, RGBA8, 200, 104, 5.0 * turn, 3.0, 0, 0, 64, 32, 1'b0, 0);
      stall_layer(0, eye, 1, RGBA8, 264, 136, -7.0 * turn, 4.0, 4, 2, 60, 30, 1'b0, 1);
      if (with_yuv) begin
        stall_layer(0, eye, 2, YUV420, 330, 170, 9.0 * turn, 5.0, 8, 4, 56, 28, 1'b0, 0);
      end
    end
    sink_timing(stall_arg("STALL_RATE", 173), stall_arg("STALL_HBLANK", 384),
                stall_arg("STALL_VBLANK", 864));

    stall_start();
    stall_submit(4, LEFT, QUARTER, RGBA8);
    stall_submit(4, RIGHT, EIGHTH, RGBA8);
    stall_submit(5, RIGHT, QUARTER, RGB10A2);
    stall_submit(5, LEFT, EIGHTH, RGBA8);
    stall_submit(6, LEFT, QUARTER, RGBA8);
    stall_submit(6, RIGHT, EIGHTH, RGB10A2);
    stall_submit(7, RIGHT, QUARTER, RGBA8);
    stall_submit(7, LEFT, EIGHTH, RGBA8);
    stall_run(90_000, 3);
  endtask

  // ---------------------------------------------------------------------------
  // best-effort contexts whose ways only display passes share

  // Three layers of ctx 0 over the whole panel, the same on both eyes
  task automatic stall_display_layers();
    for (int e = 0; e < 2; e++) begin
      eye_e eye = eye_e'(e);
      stall_layer(0, eye, 0, RGBA8, 192, 96, 0.0, 3.0, 0, 0, 64, 32, 1'b0, 0);
      stall_layer(0, eye, 1, RGBA8, 256, 128, 5.0, 4.0, 0, 0, 64, 32, 1'b0, 1);
      stall_layer(0, eye, 2, YUV420, 320, 160, 10.0, 5.0, 0, 0, 64, 32, 1'b0, 0);
    end
  endtask

  // Draw 0 has one best-effort context on ways 0xC0, which ctx 0's mask 0xF3
  // shares. Draw 1 gives ctx 0 every way and adds ctx 5 on ways 0x30, so each
  // best-effort context shares its ways with the display only.
  task automatic stall_display_draw(input int draw);
    note($sformatf("draw %0d", draw));
    stall_jobs.delete();
    mem.rng_state = 32'(stall_arg($sformatf("STALL_MEM_SEED%0d", draw),
                                  (draw == 0) ? 32'h2B5D_7E11 : 32'h6C1A_93F5));
    mem.set_latency(100, 500);

    panel_setup(64, 32);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.yuv_setup(STALL_BT709, 64, 512, 1'b0, 1'b0);
    env.reg_write(env.gaddr(G_BE_MSHR_MAX), 32'd2);

    // open the contexts
    if (draw == 0) begin
      ctx_open(0, .ways(8'hF3), .sid(8'h40), .fill(STALL_FILL[0]));
      ctx_open(4, .weight(4), .ways(8'hC0), .sid(8'h44), .best_effort(1'b1), .out_cap(136),
               .mshr_cap(1), .fill(STALL_FILL[4]));
      stall_ring(4);
    end else begin
      ctx_open(0, .ways(8'hFF), .sid(8'h40), .fill(STALL_FILL[0]));
      ctx_open(4, .weight(1), .ways(8'hC0), .sid(8'h44), .best_effort(1'b1), .out_cap(21),
               .mshr_cap(2), .fill(STALL_FILL[4]));
      ctx_open(5, .weight(4), .ways(8'h30), .sid(8'h45), .best_effort(1'b1), .out_cap(97),
               .mshr_cap(4), .fill(STALL_FILL[5]));
      stall_ring(4);
      stall_ring(5);
    end
    stall_display_layers();
    sink_timing(256, 400, 500);

    // queue the jobs once the commits are taken
    stall_start(1'b1);
    if (draw == 0) begin
      stall_submit(4, LEFT, EIGHTH, RGB10A2);
      stall_submit(4, RIGHT, EIGHTH, RGB10A2);
    end else begin
      stall_submit(4, LEFT, QUARTER, RGB10A2);
      stall_submit(4, RIGHT, EIGHTH, RGB10A2);
      stall_submit(5, RIGHT, QUARTER, RGB10A2);
      stall_submit(5, LEFT, EIGHTH, RGB10A2);
    end
    stall_run(0, 3);
  endtask

  // Run draw 0, a block reset, then draw 1. STALL_DRAW picks one of them.
  task automatic test_stall_be_display_ways();
    int only = stall_arg("STALL_DRAW", -1);
    watchdog_cycles = 1_600_000;
    for (int draw = 0; draw < 2; draw++) begin
      if (only >= 0 && draw != only) continue;
      if (draw == 1 && only < 0) begin
        block_reset(8, 1'b1);
      end
      stall_display_draw(draw);
    end
  endtask

  // ---------------------------------------------------------------------------
  // one context's reads held or late

  localparam int SLOW_FRAMES = 3;
  localparam int SLOW_FRAME_CYCLES = 32 * 524 + 600;

  // Six real-time contexts, context c owning layer c / 2 of eye c mod 2.
  task automatic slow_setup();
    bit [7:0] ways[6] = '{8'h03, 8'h0C, 8'h30, 8'hC0, 8'h18, 8'h81};
    tex_fmt_e fmts[6] = '{RGBA8, RGB10A2, RGB10A2, RGBA8, RGBA8, RGB10A2};
    real scales[6] = '{1.3, 1.2, 1.0, 1.25, 1.1, 1.3};
    real angles[6] = '{20.0, -18.0, 12.0, -15.0, -6.0, 9.0};
    mem.set_latency(200, 800);
    mem.clear_read_latency();
    slr_tb_mem_pkg::release_holds();
    panel_setup(48, 32);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    for (int c = 0; c < 6; c++) begin
      ctx_open(c, .ways(ways[c]), .sid(8'h50 + 8'(c)), .out_cap(255), .mshr_cap(20),
               .fill(STALL_FILL[c]));
    end
    for (int c = 0; c < 6; c++) begin
      eye_e eye = eye_e'(c % 2);
      stall_layer(c, eye, c / 2, fmts[c], 80, 64, angles[c], scales[c], 0, 0, 48, 32, 1'b0,
                  (c < 2) ? 0 : 1, 0.0004 * (c + 1), -0.0003 * c);
    end
    sink_timing(256, 500, 600);
  endtask

  function automatic longint unsigned slow_ctx5_lo();
    return stall_surface(4 * RIGHT + 2);
  endfunction

  // Run one trial: frame 0 as is, then context 5 slowed by mode (0 none,
  // 1 held, 2 late by 2000 cycles) while output 0 sends its next frames.
  task automatic slow_trial(input int mode, output int fills);
    string names[3] = '{"no context slowed", "ctx 5 reads held", "ctx 5 reads 2000 cycles late"};
    int start[2];
    int under0;
    int checked;
    longint unsigned deadline;
    longint unsigned lo = slow_ctx5_lo();
    longint unsigned hi = lo + 64'h100_0000 - 1;

    note($sformatf("trial: %s", names[mode]));
    slow_setup();
    stall_start();
    start[0] = frames_of(0);
    start[1] = frames_of(1);

    // frame 0 on both outputs
    while (frames_of(0) < start[0] + 1 || frames_of(1) < start[1] + 1) begin
      wait_cycles(200);
    end
    if (mode == 1) begin
      slr_tb_mem_pkg::add_hold_range(lo, hi);
      note($sformatf("from cycle %0d no read of ctx 5's surface is answered", cycle));
    end else if (mode == 2) begin
      mem.add_read_latency(lo, hi, 2200, 2800);
      note($sformatf("from cycle %0d reads of ctx 5's surface take 2200 to 2800 cycles", cycle));
    end
    env.checks_done++;
    if (frames_of(0) != start[0] + 1) begin
      env.check_fail($sformatf("%s: output 0 ended frame %0d before the reads were slowed", names[mode],
                               start[0] + 1));
    end
    for (int e = 0; e < 2; e++) begin
      void'(stall_check_frame(e, start[e], 1'b0));
      stall_next[e] = start[e] + 1;
      stall_fills[e] = "";
    end

    // Check output 0 strictly and output 1 as far as it gets. Output 0 must
    // keep its frame time, so a frame that has not ended one frame time late
    // ends the trial.
    under0 = underrun_beats_of(0);
    deadline = cycle + longint'(SLOW_FRAMES + 1) * SLOW_FRAME_CYCLES;
    while (frames_of(0) < start[0] + 1 + SLOW_FRAMES) begin
      bit underrun_ok[2] = '{1'b0, mode != 0};
      wait_cycles(1000);
      stall_service(underrun_ok);
      if (cycle > deadline) begin
        env.check_fail($sformatf("%s: output 0 ended %0d of %0d frames in %0d cycles and waits at line %0d beat %0d of frame %0d",
                                 names[mode], frames_of(0) - start[0] - 1, SLOW_FRAMES,
                                 longint'(SLOW_FRAMES + 1) * SLOW_FRAME_CYCLES, sink0.line,
                                 sink0.beat, sink0.frames_started));
        break;
      end
    end
    begin
      bit underrun_ok[2] = '{1'b0, mode != 0};
      stall_service(underrun_ok);
    end
    fills = underrun_beats_of(0) - under0;
    checked = stall_next[0] - start[0] - 1;
    note($sformatf("%s: output 0 sent %0d underrun beats in %0d checked frames (per frame%s), output 1 ended %0d frames after frame 0 (underrun beats%s) and stands at line %0d",
                   names[mode], fills, checked, stall_fills[0], frames_of(1) - start[1] - 1,
                   stall_fills[1], sink1.line));
    env.checks_done++;
    if (fills != 0) begin
      env.check_fail($sformatf("%s: output 0 sent %0d underrun beats", names[mode], fills));
    end
    if (checked < SLOW_FRAMES && cycle <= deadline) begin
      env.check_fail($sformatf("%s: only %0d frames of output 0 were checked", names[mode], checked));
    end
  endtask

  task automatic test_stall_slow_ctx();
    int fills[3];
    watchdog_cycles = 1_000_000;
    for (int mode = 0; mode < 3; mode++) begin
      if (mode != 0) begin
        block_reset(8, 1'b1);
        slr_tb_mem_pkg::release_holds();
        mem.clear_read_latency();
      end
      slow_trial(mode, fills[mode]);
    end
    $display("output 0 underrun beats after frame 0: %0d with no context slowed, %0d with ctx 5 held, %0d with ctx 5 late",
             fills[0], fills[1], fills[2]);
  endtask

  // ---------------------------------------------------------------------------
  // test selection

  task automatic run_stall_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_stall_rt_compare": test_stall_rt_compare();
      "top_stall_rt_compare_caps": test_stall_rt_compare_caps();
      "top_stall_be_pins": test_stall_be_pins();
      "top_stall_be_display_ways": test_stall_be_display_ways();
      "top_stall_slow_ctx": test_stall_slow_ctx();
      default: found = 1'b0;
    endcase
  endtask
