// Lead-floor release, YUV slot pairs and held display beats

  localparam longint unsigned REL_BASE_TEX = 40'h88_0000_0000;
  localparam longint unsigned REL_TOP_TEX = 40'h88_0100_0000;
  localparam longint unsigned REL_TOP_CHROMA = 40'h88_0200_0000;
  localparam longint unsigned REL_EXTRA_TEX = 40'h88_0300_0000;
  localparam longint unsigned REL_MESH = 40'h88_0400_0000;
  localparam longint unsigned REL_LAYER_STRIDE = 40'h0010_0000;
  localparam int unsigned REL_FILL0 = 32'hFF40_C020;
  localparam int unsigned REL_FILL2 = 32'hFF30_90E0;

  // ---------------------------------------------------------------------------
  // port monitors of these tests

  // read bytes per stream ID while counting is on
  bit              rel_count_on = 1'b0;
  longint unsigned rel_bytes_of_sid[256];

  // Once TVALID is high, TDATA, TUSER and TLAST hold until the beat is taken.
  bit              rel_hold_on = 1'b0;
  bit              rel_held[2] = '{1'b0, 1'b0};
  logic [63:0]     rel_held_data[2];
  logic            rel_held_user[2];
  logic            rel_held_last[2];
  int unsigned     rel_hold_errors = 0;
  int unsigned     rel_held_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && rel_count_on && arvalid && arready) begin
      rel_bytes_of_sid[aruser] += 32 * (longint'(arlen) + 1);
    end
  end

  // cycles of the count in which ctx 0 has its cap of reads outstanding
  longint unsigned rel_cycles_counted = 0;
  longint unsigned rel_cycles_at_cap = 0;

  always @(negedge clk) begin
    if (rst_n && rel_count_on) begin
      rel_cycles_counted++;
      if (env.ctx_out_cap[0] != 255 && env.ctx_outstanding[0] >= env.ctx_out_cap[0]) begin
        rel_cycles_at_cap++;
      end
    end
  end

  // The outputs are judged at the falling edge, from what the rising edge between sampled,
  // so a withdrawn beat is reported before the design's own assertions stop the run.
  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!rst_n || !rel_hold_on) begin
        rel_held[e] = 1'b0;
      end else begin
        if (rel_held[e]) begin
          rel_held_cycles++;
          if (!disp_tvalid[e] || disp_tdata[e] !== rel_held_data[e] ||
              disp_tuser[e] !== rel_held_user[e] || disp_tlast[e] !== rel_held_last[e]) begin
            rel_hold_errors++;
            if (rel_hold_errors <= 5) begin
              $display("ERROR hold: output %0d at cycle %0d withdrew a shown beat: tvalid %b tdata 0x%016h tuser %b tlast %b, shown 0x%016h tuser %b tlast %b",
                       e, cycle, disp_tvalid[e], disp_tdata[e], disp_tuser[e], disp_tlast[e],
                       rel_held_data[e], rel_held_user[e], rel_held_last[e]);
            end
          end
        end
        rel_held[e] = disp_tvalid[e] && !disp_tready[e];
        rel_held_data[e] = disp_tdata[e];
        rel_held_user[e] = disp_tuser[e];
        rel_held_last[e] = disp_tlast[e];
      end
    end
  end

  function automatic void rel_count_start();
    for (int s = 0; s < 256; s++) begin
      rel_bytes_of_sid[s] = 0;
    end
    rel_cycles_counted = 0;
    rel_cycles_at_cap = 0;
    rel_count_on = 1'b1;
  endfunction

  function automatic bit rel_fill_beat(input int eye);
    return disp_tdata[eye][29:0] == env.underrun_color[29:0] &&
           disp_tdata[eye][59:30] == env.underrun_color[29:0];
  endfunction

  // Count the underrun beats of a held frame.
  function automatic int rel_fill_beats(input int eye, input int frame);
    int unsigned seen[];
    int count = 0;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got) begin
      return -1;
    end
    for (int i = 0; i + 1 < seen.size(); i += 2) begin
      if (seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color) begin
        count++;
      end
    end
    return count;
  endfunction

  // Print a held frame as one character per pixel: '.' equal to the first model, 'f' to
  // the second, 'u' an underrun beat and 'x' neither.
  function automatic void rel_print_map(input int eye, input int frame, input ref_eye_t cfg,
                                        input bit [7:0] ctxs);
    int unsigned seen[];
    int unsigned normal_pix[];
    int unsigned fill_pix[];
    bit prot[];
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got) begin
      return;
    end
    env.render(eye, cfg, normal_pix, prot);
    for (int c = 0; c < 8; c++) begin
      if (ctxs[c]) begin
        cfg.ctx_halted[c] = 1'b1;
      end
    end
    env.render(eye, cfg, fill_pix, prot);
    for (int y = 0; y < cfg.height; y++) begin
      string row = "";
      for (int x = 0; x < cfg.width; x++) begin
        int i = y * cfg.width + x;
        int pair = i - (x % 2);
        if (seen[pair] == env.underrun_color && seen[pair + 1] == env.underrun_color) begin
          row = {row, "u"};
        end else if (seen[i] == normal_pix[i]) begin
          row = {row, "."};
        end else if (seen[i] == fill_pix[i]) begin
          row = {row, "f"};
        end else begin
          row = {row, "x"};
        end
      end
      $display("map eye %0d frame %0d row %2d %s", eye, frame, y, row);
    end
  endfunction

  // Report the hold monitor and fail on any withdrawn beat.
  function automatic void rel_hold_report(input string what);
    env.checks_done++;
    note($sformatf("%s: %0d cycles with a shown beat held, %0d withdrawn", what, rel_held_cycles,
                   rel_hold_errors));
    if (rel_hold_errors != 0) begin
      env.check_fail($sformatf("%s: %0d cycles in which a shown beat was withdrawn or changed before it was taken",
                               what, rel_hold_errors));
    end
  endfunction

  // Wait at a falling edge until output 0 is about to hand over a beat, or a limit passes.
  task automatic rel_wait_taken(input int limit, output bit taken, output int waited);
    taken = 1'b0;
    for (waited = 0; waited < limit; waited++) begin
      @(negedge clk);
      if (disp_tvalid[0] && disp_tready[0]) begin
        taken = 1'b1;
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // a bucket-limited context beside an unlimited one

  // Ctx 1, real-time and unlimited, owns a one-to-one base layer of each eye. Ctx 0,
  // real-time with every MSHR allowed, owns a top layer minified 3 times over the middle
  // of each eye. Ctx 0 is held by a bucket of 10 bytes/us, or with cap_held by an
  // OUT_CAP of 2 and no bucket. Every pixel must be the model's with ctx 0's layer
  // textured or in its fill colour, and no beat may be filled.
  task automatic test_floor_beside(input bit yuv_top, input bit cap_held = 1'b0);
    hmat_t h;
    int fill_pixels;
    int fill_total = 0;
    int fill_beats;
    int first;
    longint unsigned start_cycle;
    real allowance;
    real at_cap;
    localparam int WIDTH = 48;
    localparam int HEIGHT = 32;
    localparam int FRAMES = 3;
    localparam int TOP_W = 144;
    localparam int TOP_H = 96;
    localparam int RATE = 10;
    localparam int DEPTH = 600;
    localparam int OUT_CAP = 2;
    localparam int CYCLES_PER_US = 50;
    int bt709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};
    int top_pitch = yuv_top ? 320 : 4 * TOP_W;
    watchdog_cycles = 200_000;

    // panel, sinks and time base
    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(20, 40, 60));
    env.bg_color(RIGHT, pix_word(60, 40, 20));
    sink_timing(256, 100, 300);
    env.reg_write(env.gaddr(G_CYCLES_PER_US), CYCLES_PER_US);

    // ctx 1 unlimited, ctx 0 held by its bucket or its cap
    ctx_open(1, .sid(8'h41), .prot(NONSECURE));
    if (cap_held) begin
      ctx_open(0, .ways(8'h03), .rd_bytes_per_us(0), .sid(8'h40), .prot(NONSECURE),
               .depth(DEPTH), .out_cap(OUT_CAP), .mshr_cap(128), .fill(REL_FILL0));
    end else begin
      ctx_open(0, .ways(8'h03), .rd_bytes_per_us(RATE), .sid(8'h40), .prot(NONSECURE),
               .depth(DEPTH), .out_cap(255), .mshr_cap(128), .fill(REL_FILL0));
    end

    // layers of both eyes
    if (yuv_top) begin
      env.yuv_setup(bt709, 64, 512, 1'b0, 1'b0);
    end
    for (int e = 0; e < 2; e++) begin
      eye_e eye = eye_e'(e);
      longint unsigned base_tex = REL_BASE_TEX + longint'(e) * REL_LAYER_STRIDE;
      longint unsigned top_tex = REL_TOP_TEX + longint'(e) * REL_LAYER_STRIDE;
      longint unsigned top_chroma = REL_TOP_CHROMA + longint'(e) * REL_LAYER_STRIDE;
      env.fill_texture(RGBA8, base_tex, 4 * WIDTH, WIDTH, HEIGHT, 0);
      layer_bind(1, .eye(eye), .layer(0), .fmt(RGBA8), .base(base_tex), .pitch(4 * WIDTH),
                 .w(WIDTH), .h(HEIGHT), .border(32'hFF80_8080));
      make_homography(h, 0.0, 1.0, WIDTH / 2.0, HEIGHT / 2.0, WIDTH / 2.0, HEIGHT / 2.0);
      pose_write(.eye(eye), .h(h), .layer(0));
      if (yuv_top) begin
        yuv_fill(top_tex, top_chroma, top_pitch, TOP_W, TOP_H);
        layer_bind(0, .eye(eye), .layer(1), .fmt(YUV420), .base(top_tex), .pitch(top_pitch),
                   .w(TOP_W), .h(TOP_H), .chroma(top_chroma), .border(32'h0000_0000));
      end else begin
        env.fill_texture(RGBA8, top_tex, top_pitch, TOP_W, TOP_H, 1 + e);
        layer_bind(0, .eye(eye), .layer(1), .fmt(RGBA8), .base(top_tex), .pitch(top_pitch),
                   .w(TOP_W), .h(TOP_H), .border(32'h0000_0000));
      end
      make_homography(h, 3.0, 3.0, 24.0, 16.0, TOP_W / 2.0, TOP_H / 2.0);
      pose_write(.eye(eye), .h(h), .layer(1), .x0(8), .y0(4), .x1(40), .y1(28));
    end

    // both eyes from the cold start
    mem.set_latency(20, 60);
    apb_flush();
    rel_count_start();
    start_cycle = cycle;
    first = frames_of(0);
    run_frames(1);

    // Check each frame once both eyes have sent it. The sinks keep four frames, and an eye
    // that runs ahead would otherwise start to overwrite the first one before it is read.
    for (int f = first; f < first + FRAMES; f++) begin
      while (frames_of(0) <= f || frames_of(1) <= f) begin
        @(posedge clk);
      end
      for (int e = 0; e < 2; e++) begin
        fill_beats = rel_fill_beats(e, f);
        $display("output %0d frame %0d: %0d of %0d beats filled (bound 0)", e, f, fill_beats,
                 WIDTH * HEIGHT / 2);
        share_check_either(e, f, 8'b0000_0001, 1'b0, "lead floor", fill_pixels, 1'b1);
        fill_total += fill_pixels;
        if ($test$plusargs("REL_MAP")) begin
          rel_print_map(e, f, env.active_cfg[e], 8'b0000_0001);
        end
      end
    end
    rel_count_on = 1'b0;
    note($sformatf("frames %0d and %0d sent", frames_of(0), frames_of(1)));

    // ctx 0 must read at its bucket's rate, or nothing holds it
    if (!cap_held) begin
      allowance = real'(RATE) * real'(cycle - start_cycle) / CYCLES_PER_US + DEPTH;
      note($sformatf("ctx 0 read %0d bytes in %0d cycles, %0.0f allowed by its bucket; ctx 1 read %0d bytes",
                     rel_bytes_of_sid[8'h40], cycle - start_cycle, allowance,
                     rel_bytes_of_sid[8'h41]));
      env.checks_done++;
      if (real'(rel_bytes_of_sid[8'h40]) < 0.5 * allowance) begin
        env.check_fail("ctx 0 read less than half of its bucket, so the case is void");
      end
    end

    // Ctx 0 must sit at its cap for at least half of the run, or the cap did not hold it.
    if (cap_held) begin
      at_cap = real'(rel_cycles_at_cap) / real'(rel_cycles_counted);
      note($sformatf("ctx 0 had %0d reads outstanding (its cap) in %0d of %0d cycles (%0.3f), at most %0d; it read %0d bytes over %0d and %0d frames of the eyes; ctx 1 read %0d bytes",
                     OUT_CAP, rel_cycles_at_cap, rel_cycles_counted, at_cap,
                     env.ctx_max_outstanding[0], rel_bytes_of_sid[8'h40], frames_of(0) - first,
                     frames_of(1) - first, rel_bytes_of_sid[8'h41]));
      env.checks_done++;
      if (at_cap < 0.5) begin
        env.check_fail("ctx 0 sat at its cap in less than half of the run, so the case is void");
      end
    end

    note($sformatf("%0d pixels in ctx 0's fill colour over %0d frames of both eyes, %0d display slots of ctx 0 released",
                   fill_total, FRAMES, env.released_display[0]));

    // A held context that never shows its fill colour was not held below the floor.
    if (cap_held) begin
      env.checks_done++;
      if (fill_total == 0) begin
        env.check_fail("no pixel of ctx 0's layer is in its fill colour, so the case is void");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // a YUV layer whose luma and chroma slots go different ways

  // Eye 1 shows a YUV layer of ctx 2 under an RGBA8 layer of ctx 0, and eye 0 a mesh
  // layer of ctx 2 that keeps ctx 2's bucket busy. Each pixel of eye 1 must be the model's
  // with ctx 2's layer sampled or in its fill colour.
  task automatic test_yuv_release_pair();
    hmat_t h;
    int fill_pixels;
    int fill_total = 0;
    int first;
    localparam int WIDTH = 32;
    localparam int HEIGHT = 48;
    int frames = 4;
    int hblank = 240;
    int vblank = 1000;
    int beats = 173;
    int lat_min = 20;
    int lat_max = 60;
    real yuv_scale = 0.0;
    real yuv_angle = 0.0;
    real wide_angle = 0.0;
    real mesh_angle = 0.0;
    localparam int YUV_W = 33;
    localparam int YUV_H = 31;
    localparam int YUV_PITCH = 128;
    localparam int WIDE_W = 224;
    localparam int WIDE_H = 7;
    localparam int MESH_W = 272;
    localparam int MESH_H = 83;
    int bt709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};
    real scale[3] = '{1.0, 1.0, 1.0};
    real zero[3] = '{0.0, 0.0, 0.0};
    watchdog_cycles = 400_000;

    // side-by-side panel and time base
    panel_setup(WIDTH, HEIGHT, 1'b1);
    env.bg_color(LEFT, pix_word(90, 30, 60));
    env.bg_color(RIGHT, pix_word(30, 90, 60));
    env.reg_write(env.gaddr(G_CYCLES_PER_US), 68);

    // ctx 2 limited, the others at their reset caps
    ctx_open(2, .ways(8'h95), .rd_bytes_per_us(112), .sid(8'h52), .prot(NONSECURE), .depth(1944),
             .out_cap(60), .mshr_cap(68), .fill(REL_FILL2));
    ctx_open(0, .sid(8'h50), .prot(NONSECURE), .fill(REL_FILL0));
    ctx_open(1, .sid(8'h51), .prot(NONSECURE));
    ctx_open(3, .sid(8'h53), .prot(NONSECURE));

    // eye 1: YUV layer of ctx 2 over the whole panel
    env.yuv_setup(bt709, 64, 512, 1'b0, 1'b0);
    yuv_fill(REL_TOP_TEX, REL_TOP_CHROMA, YUV_PITCH, YUV_W, YUV_H);
    layer_bind(2, .eye(RIGHT), .layer(0), .fmt(YUV420), .base(REL_TOP_TEX), .pitch(YUV_PITCH),
               .w(YUV_W), .h(YUV_H), .chroma(REL_TOP_CHROMA), .border(32'hFF20_80E0));
    void'($value$plusargs("REL_FRAMES=%d", frames));
    void'($value$plusargs("REL_YUV_SCALE=%f", yuv_scale));
    void'($value$plusargs("REL_YUV_ANGLE=%f", yuv_angle));
    void'($value$plusargs("REL_WIDE_ANGLE=%f", wide_angle));
    void'($value$plusargs("REL_MESH_ANGLE=%f", mesh_angle));
    if (yuv_scale == 0.0) begin
      h = '{round_fixed(real'(YUV_W) / WIDTH, 24), 0, 0, 0, round_fixed(real'(YUV_H) / HEIGHT, 24),
            0, 0, 0, round_fixed(1.0, 24)};
    end else begin
      make_homography(h, yuv_angle, yuv_scale, WIDTH / 2.0, HEIGHT / 2.0, YUV_W / 2.0,
                      YUV_H / 2.0);
    end
    pose_write(.eye(RIGHT), .h(h), .layer(0));

    // eye 1: wide RGBA8 layer of ctx 0 minified 8 times on top
    env.fill_texture(RGBA8, REL_EXTRA_TEX, 4 * WIDE_W, WIDE_W, WIDE_H, 1);
    layer_bind(0, .eye(RIGHT), .layer(1), .fmt(RGBA8), .base(REL_EXTRA_TEX), .pitch(4 * WIDE_W),
               .w(WIDE_W), .h(WIDE_H), .border(32'h0000_0000));
    make_homography(h, wide_angle, 8.0, WIDTH / 2.0, HEIGHT / 2.0, WIDE_W / 2.0, WIDE_H / 2.0);
    pose_write(.eye(RIGHT), .h(h), .layer(1));

    // eye 0: mesh layer of ctx 2 minified 4.4 times
    env.fill_texture(RGBA8, REL_BASE_TEX, 4 * MESH_W, MESH_W, MESH_H, 2);
    mesh_barrel(REL_MESH, WIDTH, HEIGHT, 0.05, scale, zero, zero);
    layer_bind(2, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REL_BASE_TEX), .pitch(4 * MESH_W),
               .w(MESH_W), .h(MESH_H), .mesh(REL_MESH), .warp(MESH), .border(32'hFF60_3010));
    make_homography(h, mesh_angle, 4.4, WIDTH / 2.0, HEIGHT / 2.0, MESH_W / 2.0, MESH_H / 2.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));

    // This sink timing and read latency bring the last row pair of frame 1 under the lead
    // floor while it waits on ctx 2. The plusargs are for probing nearby timings.
    void'($value$plusargs("REL_HBLANK=%d", hblank));
    void'($value$plusargs("REL_VBLANK=%d", vblank));
    void'($value$plusargs("REL_BEATS=%d", beats));
    sink_timing(beats, hblank, vblank);
    void'($value$plusargs("REL_LAT_MIN=%d", lat_min));
    void'($value$plusargs("REL_LAT_MAX=%d", lat_max));
    mem.set_latency(lat_min, lat_max);

    // both eyes from the cold start
    apb_flush();
    first = frames_of(1);
    run_frames(frames);

    // eye 1 in every frame, fill beats reported but allowed, as ctx 2 is its own limit
    for (int f = first; f < first + frames; f++) begin
      if ($test$plusargs("REL_MAP")) begin
        rel_print_map(1, f, env.active_cfg[1], 8'b0000_0100);
      end
      share_check_either(1, f, 8'b0000_0100, 1'b1, "YUV slot pair", fill_pixels);
      fill_total += fill_pixels;
    end
    note($sformatf("%0d pixels of eye 1 in ctx 2's fill colour", fill_total));
  endtask

  // ---------------------------------------------------------------------------
  // a shown beat held across a register write

  // One real-time context with small caps and a slow bucket owns two minified layers of
  // each eye of a side-by-side panel, so the outputs underrun.
  task automatic rel_starved_sbs_setup(input int width, input int height);
    hmat_t h;
    panel_setup(width, height, 1'b1);
    env.bg_color(LEFT, pix_word(10, 200, 30));
    env.bg_color(RIGHT, pix_word(200, 10, 30));
    ctx_open(0, .ways(8'h0F), .rd_bytes_per_us(100), .sid(8'h60), .prot(NONSECURE), .depth(256),
             .out_cap(8), .mshr_cap(8), .fill(REL_FILL0));
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < 2; l++) begin
        longint unsigned tex = REL_BASE_TEX + longint'(2 * e + l) * REL_LAYER_STRIDE;
        env.fill_texture(RGBA8, tex, 768, 192, 192, l == 0 ? 0 : 1);
        layer_bind(0, .eye(eye_e'(e)), .layer(l), .fmt(RGBA8), .base(tex), .pitch(768), .w(192),
                   .h(192), .border(32'h8020_4060));
        make_homography(h, 5.0 + 7.0 * l - 3.0 * e, 3.0 + l, width / 2.0, height / 2.0, 96.0,
                        96.0);
        pose_write(.eye(eye_e'(e)), .h(h), .layer(l));
      end
    end
  endtask

  // Write CTRL to 0 while output 0 shows the fill beat of the first position of a line
  // in the sink's horizontal blank. The beat must stay shown until the sink takes it.
  task automatic test_tvalid_ctrl_stop();
    hmat_t h;
    localparam int SIZE = 48;
    localparam int LINE = 36;
    localparam int HBLANK = 100;
    bit found = 1'b0;
    bit taken;
    int waited;
    int line = -1;
    watchdog_cycles = 400_000;

    rel_starved_sbs_setup(SIZE, SIZE);

    // An unlimited ctx 1 thrashes a third layer of eye 0 in two ways. Its reads are held
    // for 16 lines from line 28, so the output underruns there even when the lead floor
    // releases ctx 0's passes.
    env.fill_texture(RGBA8, REL_EXTRA_TEX, 768, 192, 192, 1);
    ctx_open(1, .ways(8'h30), .sid(8'h61), .prot(NONSECURE));
    layer_bind(1, .eye(LEFT), .layer(2), .fmt(RGBA8), .base(REL_EXTRA_TEX), .pitch(768), .w(192),
               .h(192), .border(32'h8020_4060));
    make_homography(h, -9.0, 3.5, SIZE / 2.0, SIZE / 2.0, 96.0, 96.0);
    pose_write(.eye(LEFT), .h(h), .layer(2));
    sink_timing(256, HBLANK, 300);
    apb_flush();
    engine_start(2'b11);
    apb_flush();
    rel_hold_on = 1'b1;
    fork
      begin
        while (!(sink0.line >= 28 && int'(sink0.state) == ISO_SINK_ACTIVE)) begin
          @(posedge clk);
        end
        note($sformatf("holding ctx 1's reads at line %0d for 16 lines", sink0.line));
        slr_tb_mem_pkg::add_hold_range(REL_EXTRA_TEX, REL_EXTRA_TEX + 768 * 193 - 1);
        wait_cycles(16 * (SIZE / 2 + HBLANK));
        slr_tb_mem_pkg::release_holds();
      end
    join_none

    // find a line from LINE on whose first beat is shown as fill in the blank
    while (!found && frames_of(0) < 3) begin
      @(negedge clk);
      if (int'(sink0.state) == ISO_SINK_HBLANK && sink0.line >= LINE && disp_tvalid[0] &&
          !disp_tready[0] && rel_fill_beat(0)) begin
        found = 1'b1;
        line = sink0.line;
      end
    end
    env.checks_done++;
    if (!found) begin
      env.check_fail($sformatf("no first beat of line %0d or later was shown as fill in a blank",
                               LINE));
      rel_hold_on = 1'b0;
      return;
    end
    note($sformatf("output 0 shows fill for line %0d of frame %0d in its blank; CTRL written to 0",
                   line, sink0.frames_started));

    // stop the engine as the first step of a clean stop; the sinks leave after the beat
    sink0.halt(1'b1);
    sink1.halt(1'b1);
    apb.write(env.gaddr(G_CTRL), 32'h0);
    env.engine_on = 1'b0;
    env.eyes_on = 2'b00;
    note($sformatf("CTRL written at cycle %0d: sink state %0d, tvalid %b, tready %b", apb.last_done_cycle,
                   int'(sink0.state), disp_tvalid[0], disp_tready[0]));
    if (int'(sink0.state) != ISO_SINK_HBLANK) begin
      env.check_fail("the write did not complete inside the sink's blank");
    end

    // the held beat must be taken once the blank ends
    rel_wait_taken(4 * HBLANK, taken, waited);
    @(posedge clk);
    rel_hold_on = 1'b0;
    if (!taken) begin
      env.check_fail($sformatf("the beat shown for line %0d was not taken within %0d cycles",
                               line, 4 * HBLANK));
      sink0.halt(1'b0);
      sink1.halt(1'b0);
    end else begin
      note($sformatf("beat taken %0d cycles after the write", waited));
    end
    rel_hold_report("CTRL written to 0");
    slr_tb_mem_pkg::release_holds();
    wait_cycles(20);
  endtask

  // Raise LEAD_TARGET while output 0 shows a frame's first beat in the sink's vertical
  // blank. The output shows that beat once LEAD_TARGET - 1 lines are complete, so the
  // raise changes the lines it waits for, but the shown beat must stay shown.
  task automatic test_tvalid_first_beat();
    hmat_t h;
    localparam int SIZE = 48;
    bit found = 1'b0;
    bit taken;
    int waited;
    watchdog_cycles = 300_000;

    panel_setup(SIZE, SIZE);
    env.bg_color(LEFT, pix_word(50, 100, 150));
    env.fill_texture(RGBA8, REL_BASE_TEX, 256, 64, 64, 2);
    ctx_open(0, .ways(8'h0F), .sid(8'h60), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REL_BASE_TEX), .pitch(256), .w(64),
               .h(64));
    make_homography(h, 4.0, 1.1, SIZE / 2.0, SIZE / 2.0, 32.0, 32.0);
    pose_write(.eye(LEFT), .h(h));
    env.reg_write(env.gaddr(G_LEAD_TARGET), 2);
    sink_timing(256, 100, 3000);
    apb_flush();
    engine_start(2'b01);
    apb_flush();
    rel_hold_on = 1'b1;

    // a first beat shown in the vertical blank after frame 0
    while (!found && frames_of(0) < 3) begin
      @(negedge clk);
      if (frames_of(0) >= 1 && disp_tvalid[0] && disp_tuser[0] && !disp_tready[0]) begin
        found = 1'b1;
      end
    end
    env.checks_done++;
    if (!found) begin
      env.check_fail("no first beat of a frame was shown before the sink was ready");
      rel_hold_on = 1'b0;
      return;
    end
    note($sformatf("output 0 shows the first beat of frame %0d in the vertical blank; LEAD_TARGET raised to 6",
                   frames_of(0)));
    apb.write(env.gaddr(G_LEAD_TARGET), 32'd6);
    rel_wait_taken(4000, taken, waited);
    if (!taken) begin
      env.check_fail("the first beat was not taken within 4000 cycles");
    end else begin
      note($sformatf("first beat taken %0d cycles after the write", waited));
    end

    // the rest of the frame and one more
    run_frames(2);
    rel_hold_on = 1'b0;
    rel_hold_report("LEAD_TARGET raised");
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // Switch a two-panel link to side-by-side layout while both sinks are in their vertical
  // blank, output 0 shows its frame's first beat and output 1 has none to show yet. Eye 1
  // thrashes four minified layers of an unlimited context, so it has its first lines later
  // than eye 0. In side-by-side layout a first beat also waits for the other eye, but the
  // shown beat must stay shown. Output 1's sink leaves at the switch, so the hold is judged
  // whether or not output 0's beat is taken by its own sink alone.
  task automatic test_tvalid_first_beat_sbs();
    hmat_t h;
    localparam int SIZE = 48;
    localparam int SINK_VBLANK = 4;
    bit found = 1'b0;
    bit taken;
    int waited;
    watchdog_cycles = 300_000;

    panel_setup(SIZE, SIZE);
    env.bg_color(LEFT, pix_word(50, 100, 150));
    env.bg_color(RIGHT, pix_word(150, 100, 50));
    ctx_open(1, .ways(8'h0F), .sid(8'h61), .prot(NONSECURE));
    // Cap the thrashing context below the 128 MSHRs, so it is held by its own limit and its
    // passes in the shared compare stage are released while either eye is below the floor.
    // With reset caps eye 0 waits behind it in that stage and underruns, which the rules allow.
    ctx_open(2, .ways(8'hF0), .sid(8'h62), .prot(NONSECURE), .mshr_cap(64));
    env.fill_texture(RGBA8, REL_BASE_TEX, 256, 64, 64, 2);
    layer_bind(1, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REL_BASE_TEX), .pitch(256), .w(64),
               .h(64));
    make_homography(h, 4.0, 1.1, SIZE / 2.0, SIZE / 2.0, 32.0, 32.0);
    pose_write(.eye(LEFT), .h(h));
    for (int l = 0; l < 4; l++) begin
      longint unsigned tex = REL_TOP_TEX + longint'(l) * REL_LAYER_STRIDE;
      env.fill_texture(RGBA8, tex, 768, 192, 192, l == 0 ? 0 : 1);
      layer_bind(2, .eye(RIGHT), .layer(l), .fmt(RGBA8), .base(tex), .pitch(768), .w(192),
                 .h(192), .border(32'h8020_4060));
      make_homography(h, -6.0 + 5.0 * l, 3.0 + 0.3 * l, SIZE / 2.0, SIZE / 2.0, 96.0, 96.0);
      pose_write(.eye(RIGHT), .h(h), .layer(l));
    end
    sink_timing(256, 100, 3000);
    apb_flush();
    engine_start(2'b11);
    apb_flush();
    rel_hold_on = 1'b1;

    // both sinks in their blank, output 0 showing a first beat and output 1 none
    while (!found && frames_of(0) < 4) begin
      @(negedge clk);
      if (frames_of(0) >= 1 && frames_of(1) >= 1 && disp_tvalid[0] && disp_tuser[0] &&
          !disp_tready[0] && !disp_tvalid[1] && int'(sink0.state) == SINK_VBLANK &&
          int'(sink1.state) == SINK_VBLANK) begin
        found = 1'b1;
      end
    end
    env.checks_done++;
    if (!found) begin
      env.target_miss("case_not_reached", "output 0 never showed a first beat while both sinks were in their blank and output 1 showed none");
      rel_hold_on = 1'b0;
      return;
    end
    note($sformatf("output 0 shows the first beat of frame %0d, output 1 none; side-by-side layout set",
                   frames_of(0)));
    sink1.halt(1'b0);
    // pair the sinks' readys from the write on
    sbs_follow_on = 1'b1;
    apb.write(env.gaddr(G_CTRL), 32'hF);
    rel_wait_taken(4000, taken, waited);
    note(taken ? $sformatf("first beat taken %0d cycles after the write", waited)
               : "first beat not taken by output 0's sink alone within 4000 cycles");

    // leave both sinks and stop the engine
    sink0.halt(1'b0);
    wait_cycles(2);
    rel_hold_on = 1'b0;
    rel_hold_report("side-by-side layout set");
    apb.write(env.gaddr(G_CTRL), 32'h0);
    sbs_follow_on = 1'b0;
    env.engine_on = 1'b0;
    env.eyes_on = 2'b00;
  endtask

  task automatic run_release_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_floor_beside": test_floor_beside(1'b0);
      "top_floor_beside_yuv": test_floor_beside(1'b1);
      "top_floor_beside_cap": test_floor_beside(1'b0, 1'b1);
      "top_yuv_release_pair": test_yuv_release_pair();
      "top_tvalid_ctrl_stop": test_tvalid_ctrl_stop();
      "top_tvalid_first_beat": test_tvalid_first_beat();
      "top_tvalid_first_beat_sbs": test_tvalid_first_beat_sbs();
      default: found = 1'b0;
    endcase
  endtask
