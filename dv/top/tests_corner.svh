// Corner-case tests

  // ---------------------------------------------------------------------------
  // W at and below zero

  // The pose puts W at exactly zero in column 31, below zero to its left and above it to the
  // right, the same on every row. Divided naively, most samples behind the eye would land inside
  // the texture, so a design that divides them shows texels where the border colour belongs.
  task automatic test_w_zero(input int w_thresh);
    hmat_t h = '{1280, 0, -152, 1280, 32, -161, 32'h0020_0000, 0, -1008};
    int behind_inside = 0;
    int at_zero = 0;
    int sampled_inside = 0;
    int border_ahead = 0;
    watchdog_cycles = 200_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h44), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80),
               .border(32'hFF20_80C0));
    env.w_threshold(w_thresh);
    pose_write(.eye(LEFT), .h(h));
    note($sformatf("W_THRESH 0x%08h", w_thresh));

    // classify every sample of the pose with the model
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        int px;
        int py;
        longint big_x;
        longint big_y;
        longint big_w;
        bit border;
        int u;
        int v;
        slr_ref_pkg::sample_position(env.active_cfg[0], 0, 2 * x + 1, 2 * y + 1, 0, px, py);
        slr_ref_pkg::homography(env.active_cfg[0].layer[0].h, px, py, big_x, big_y, big_w);
        slr_ref_pkg::sample_uv(env.active_cfg[0], 0, 2 * x + 1, 2 * y + 1, 0, border, u, v);
        if (big_w == 0) begin
          at_zero++;
        end else if (big_w < 0) begin
          real naive_u = real'(big_x) / real'(big_w) * 65536.0;
          real naive_v = real'(big_y) / real'(big_w) * 65536.0;
          if (naive_u > 0.0 && naive_u < 80.0 && naive_v > 0.0 && naive_v < 80.0) begin
            behind_inside++;
          end
        end
        if (big_w <= 0 && !border) begin
          env.check_fail($sformatf("model samples pixel (%0d, %0d) with W %0d", x, y, big_w));
        end
        if (big_w >= 64'sd65536 && border) begin
          border_ahead++;
        end
        if (!border && u >= 0 && u < 80 * 1024 && v >= 0 && v < 80 * 1024) begin
          sampled_inside++;
        end
      end
    end
    note($sformatf("%0d samples at W = 0, %0d behind the eye that would land in the texture, %0d sampled inside it",
                   at_zero, behind_inside, sampled_inside));
    env.checks_done++;
    if (at_zero == 0 || behind_inside == 0 || sampled_inside == 0) begin
      env.check_fail("the pose does not cover W = 0, W < 0 and sampled pixels");
    end
    if (border_ahead != 0) begin
      env.check_fail($sformatf("%0d samples ahead of the eye are border", border_ahead));
    end

    // run and compare with the model
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // ---------------------------------------------------------------------------
  // footprints across four banks

  // A tap pair across a tile column (i0 & 7 = 7) and a tile row (j0 odd) needs four lines,
  // one in each of four banks. A small rotation gives many such footprints at every phase, and
  // footprints across only a tile column or only a tile row, which take two lines.
  task automatic test_bank_straddle();
    int straddles = 0;
    int across_column = 0;
    int across_row = 0;
    int layer_width;
    int layer_height;
    watchdog_cycles = 200_000;

    single_layer_setup(64, 64, 3.0, 1.0);
    layer_width = env.active_cfg[0].layer[0].width;
    layer_height = env.active_cfg[0].layer[0].height;

    // count footprints with four weighted taps in four banks
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        for (int c = 0; c < 3; c++) begin
          bit border;
          int u;
          int v;
          int i0;
          int j0;
          int weight[4];
          slr_ref_pkg::sample_uv(env.active_cfg[0], 0, 2 * x + 1, 2 * y + 1, c, border, u, v);
          if (border) continue;
          slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
          if (i0 < 0 || i0 + 1 >= layer_width || j0 < 0 || j0 + 1 >= layer_height) continue;
          if ((i0 & 7) == 7 && (j0 & 1) == 1 && weight[3] != 0) begin
            straddles++;
          end else if ((i0 & 7) == 7 && weight[1] + weight[3] != 0) begin
            across_column++;
          end else if ((j0 & 1) == 1 && weight[2] + weight[3] != 0) begin
            across_row++;
          end
        end
      end
    end
    note($sformatf("%0d of %0d samples take four lines in four banks", straddles, 64 * 64 * 3));
    note($sformatf("%0d samples take two lines across a tile column and %0d across a tile row",
                   across_column, across_row));
    env.checks_done++;
    if (straddles == 0 || across_column == 0 || across_row == 0) begin
      env.check_fail("the pose lacks footprints across four banks, a tile column or a tile row");
    end

    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 2));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 1));
  endtask

  // ---------------------------------------------------------------------------
  // shadow pose write in the last cycle before a slice start

  localparam int CORNER_LINE_CYCLES = 160;
  localparam int CORNER_SLICES = 4;

  int unsigned corner_pix_a[];
  int unsigned corner_pix_b[];
  bit          corner_prot_a[];
  bit          corner_prot_b[];
  hmat_t       corner_pose_a;
  hmat_t       corner_pose_b;

  // Start the engine with pose A. Once frame 0 is out, queue a pose commit and right behind it a
  // write of H2 that turns pose A into pose B, so that the commit completes "delay" cycles later
  // and the write two cycles after it. Over "frames" frames from frame 1, first_b is the first
  // slice that uses pose B (CORNER_SLICES x frames when none does), and valid says that every
  // slice matched one pose with A before B.
  task automatic write_trial(input int delay, input int frames, output int first_b,
                             output bit valid, output longint unsigned commit_cycle,
                             output longint unsigned write_cycle);
    longint unsigned start;
    int unsigned ticket;
    int frame;
    string bands = "";

    block_reset(4, 1'b1);
    single_layer_setup(64, 64, 0.0, 1.0, .fill(1'b0));
    pose_write(.eye(LEFT), .h(corner_pose_a));
    sink_timing(173, CORNER_LINE_CYCLES - 48, 2 * CORNER_LINE_CYCLES);
    engine_start(2'b01);
    frame = frames_of(0) + 1;
    apb_flush();
    while (frames_of(0) < frame) begin
      @(posedge clk);
    end

    // queue the commit and the write back to back
    start = apb.cycle;
    while (apb.cycle + 2 < start + delay) begin
      @(posedge clk);
    end
    ticket = apb.queue.issued;
    env.reg_write(env.gaddr(G_POSE_COMMIT), 32'h1);
    env.reg_write(env.pose_addr(0, P_H0 + 12'd8), corner_pose_b[2]);
    while (apb.queue.completed <= ticket) begin
      @(posedge clk);
    end
    commit_cycle = apb.last_done_cycle - start;
    while (apb.queue.completed <= ticket + 1) begin
      @(posedge clk);
    end
    write_cycle = apb.last_done_cycle - start;
    if (write_cycle != commit_cycle + 2) begin
      env.check_fail($sformatf("the write completed %0d cycles after the commit, expected 2",
                               write_cycle - commit_cycle));
    end
    while (frames_of(0) < frame + frames) begin
      @(posedge clk);
    end

    // classify each slice
    valid = 1'b1;
    first_b = CORNER_SLICES * frames;
    for (int f = 0; f < frames; f++) begin
      for (int s = 0; s < CORNER_SLICES; s++) begin
        int miss_a = compare_frame(0, frame + f, corner_pix_a, corner_prot_a, TOL, 16 * s,
                                   16 * s + 16, 1'b1);
        int miss_b = compare_frame(0, frame + f, corner_pix_b, corner_prot_b, TOL, 16 * s,
                                   16 * s + 16, 1'b1);
        if (miss_a == 0 && miss_b != 0) begin
          bands = {bands, "A"};
          if (first_b != CORNER_SLICES * frames) begin
            valid = 1'b0;
          end
        end else if (miss_b == 0 && miss_a != 0) begin
          bands = {bands, "B"};
          if (first_b == CORNER_SLICES * frames) begin
            first_b = CORNER_SLICES * f + s;
          end
        end else begin
          bands = {bands, "?"};
          valid = 1'b0;
        end
      end
    end
    note($sformatf("write trial: commit done %0d and write %0d cycles after frame 0, slices %s",
                   commit_cycle, write_cycle, bands));
  endtask

  task automatic test_pose_write_last_cycle();
    ref_eye_t cfg;
    int lo;
    int hi;
    int k_lo;
    int k_hi;
    int k;
    bit valid;
    longint unsigned commit_cycle;
    longint unsigned write_lo;
    longint unsigned write_cycle;
    int trials = 0;
    watchdog_cycles = 1_200_000;

    // expected frames for both poses, which differ in every slice
    make_homography(corner_pose_a, 4.0, 1.0, 32.0, 32.0, 40.0, 48.0);
    corner_pose_b = corner_pose_a;
    corner_pose_b[2] = corner_pose_a[2] + 3 * 65536;
    single_layer_setup(64, 64, 0.0, 1.0);
    cfg = env.active_cfg[0];
    cfg.layer[0].h = corner_pose_a;
    env.render(0, cfg, corner_pix_a, corner_prot_a);
    cfg.layer[0].h = corner_pose_b;
    env.render(0, cfg, corner_pix_b, corner_prot_b);
    for (int s = 0; s < CORNER_SLICES; s++) begin
      int differ = 0;
      for (int p = 64 * 16 * s; p < 64 * 16 * (s + 1); p++) begin
        if (corner_pix_a[p] != corner_pix_b[p]) differ++;
      end
      if (differ == 0) begin
        env.check_fail($sformatf("poses A and B give the same slice %0d", s));
        return;
      end
    end

    // bracket a slice start
    lo = 60;
    hi = lo + 36 * CORNER_LINE_CYCLES;
    write_trial(lo, 1, k_lo, valid, commit_cycle, write_lo);
    trials++;
    if (!valid || k_lo >= CORNER_SLICES) begin
      env.check_fail("frame 1 of the early write is not split at a slice boundary");
      return;
    end
    write_trial(hi, 1, k_hi, valid, commit_cycle, write_cycle);
    trials++;
    if (!valid || k_hi <= k_lo) begin
      env.check_fail($sformatf("a later write did not move the switch (slice %0d, then %0d)", k_lo,
                               k_hi));
      return;
    end

    // bisect to the last write that the commit at slice k_lo still sees
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      write_trial(mid, 1, k, valid, commit_cycle, write_cycle);
      trials++;
      if (!valid) begin
        env.check_fail($sformatf("write at delay %0d tore a slice", mid));
        return;
      end
      if (k == k_lo) begin
        lo = mid;
        write_lo = write_cycle;
      end else begin
        hi = mid;
      end
    end
    note($sformatf("after %0d trials: a write done at %0d is taken at slice %0d", trials, write_lo,
                   k_lo));

    // One and two cycles later the write misses that slice start, which still takes the commit,
    // so two frames keep pose A. Three cycles later the commit misses it as well, and both are
    // taken at the next slice start.
    env.checks_done++;
    for (int step = 1; step <= 3; step++) begin
      int expected = (step == 3) ? k_lo + 1 : 2 * CORNER_SLICES;
      write_trial(lo + step, 2, k, valid, commit_cycle, write_cycle);
      if (write_cycle != write_lo + step) begin
        env.check_fail($sformatf("delay %0d completed its write at %0d, expected %0d", lo + step,
                                 write_cycle, write_lo + step));
      end
      if (!valid || k != expected) begin
        env.check_fail($sformatf("write %0d cycles after the last one taken switches at slice %0d, expected %0d",
                                 step, k, expected));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // layers entirely off the panel

  localparam longint unsigned OFF_WB = 40'h90_4000_0000;

  // Count the pixels of an eye that change when one layer's rectangle is moved onto the whole
  // panel, so an off-panel layer is known to show if its rectangle were ignored.
  function automatic int offpanel_visible(input int eye, input int layer);
    ref_eye_t cfg;
    int unsigned on_pix[];
    int unsigned off_pix[];
    bit prot[];
    int count = 0;
    cfg = env.active_cfg[eye];
    env.render(eye, cfg, off_pix, prot);
    cfg.layer[layer].x0 = 0;
    cfg.layer[layer].y0 = 0;
    cfg.layer[layer].x1 = cfg.width;
    cfg.layer[layer].y1 = cfg.height;
    env.render(eye, cfg, on_pix, prot);
    foreach (on_pix[i]) begin
      if (on_pix[i] != off_pix[i]) count++;
    end
    return count;
  endfunction

  // Eye 0 has three layers whose rectangles start exactly at the right or bottom edge or run
  // to the largest coordinate, one of them protected by a secure context, and a writeback
  // job captures that eye. Eye 1 has layers that cover only its last column or last row,
  // and one far off the panel.
  task automatic test_offpanel_edges();
    hmat_t h;
    int visible;
    bit done;
    watchdog_cycles = 400_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 80, 40));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    env.fill_texture(RGBA8, TEX1, 384, 80, 80, 0);
    env.fill_texture(RGBA8, TEX2, 384, 80, 80, 1);
    env.fill_texture(RGBA8, TEX3, 384, 80, 80, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h51), .prot(SECURE));
    env.ring_setup(0, 40'h88_0000_0000, 1);
    make_homography(h, 0.0, 1.0, 32.0, 32.0, 40.0, 40.0);

    // eye 0: base layer and three layers beside or below the panel
    layer_bind(0, .eye(LEFT), .layer(0), .base(TEX0), .pitch(384), .w(80), .h(80));
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(0, .eye(LEFT), .layer(1), .base(TEX1), .pitch(384), .w(80), .h(80));
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(64), .y0(0), .x1(4095), .y1(4095));
    layer_bind(0, .eye(LEFT), .layer(2), .base(TEX2), .pitch(384), .w(80), .h(80));
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(0), .y0(64), .x1(64), .y1(4095));
    layer_bind(1, .eye(LEFT), .layer(3), .base(TEX3), .pitch(384), .w(80), .h(80),
               .protect(1'b1));
    pose_write(.eye(LEFT), .h(h), .layer(3), .x0(64), .y0(64), .x1(65), .y1(65));

    // eye 1: last column, last row and a rectangle far outside
    layer_bind(0, .eye(RIGHT), .layer(0), .base(TEX0), .pitch(384), .w(80), .h(80));
    pose_write(.eye(RIGHT), .h(h), .layer(0));
    layer_bind(0, .eye(RIGHT), .layer(1), .base(TEX1), .pitch(384), .w(80), .h(80));
    pose_write(.eye(RIGHT), .h(h), .layer(1), .x0(63), .y0(0), .x1(64), .y1(64));
    layer_bind(0, .eye(RIGHT), .layer(2), .base(TEX2), .pitch(384), .w(80), .h(80));
    pose_write(.eye(RIGHT), .h(h), .layer(2), .x0(0), .y0(63), .x1(64), .y1(64));
    layer_bind(0, .eye(RIGHT), .layer(3), .base(TEX3), .pitch(384), .w(80), .h(80));
    pose_write(.eye(RIGHT), .h(h), .layer(3), .x0(4000), .y0(4000), .x1(4095), .y1(4095));

    // every layer must show once on the panel
    env.checks_done++;
    for (int e = 0; e < 2; e++) begin
      for (int l = 1; l < 4; l++) begin
        visible = offpanel_visible(e, l);
        note($sformatf("eye %0d layer %0d changes %0d pixels when placed on the whole panel", e,
                       l, visible));
        if (visible == 0) begin
          env.check_fail($sformatf("eye %0d layer %0d would not show on the panel", e, l));
        end
      end
    end

    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));

    // capture eye 0 with a writeback job
    note("writeback of eye 0");
    job_submit(0, .kind(WRITEBACK), .dst(OFF_WB), .scale(FULL), .eye(LEFT), .fmt(RGBA8),
               .pitch(256));
    iso_wait_job(0, 1, 100_000, done);
    env.checks_done++;
    if (!done) begin
      env.check_fail("the writeback job of eye 0 did not complete");
    end else begin
      env.check_writeback(LEFT, OFF_WB, 256, RGBA8);
    end

    // report the memory traffic of each texture
    foreach (env.rd_ranges[i]) begin
      note($sformatf("eye %0d %s: %0d reads", env.rd_ranges[i].eye, env.rd_ranges[i].what,
                     env.rd_ranges[i].reads));
    end
  endtask

  // ---------------------------------------------------------------------------
  // 4:2:0 chroma at the right edge of an odd width

  // A 45 x 37 YUV layer is magnified four times around its right edge, so many samples take
  // chroma from the last chroma column (22, paired with luma column 44 alone) and clamp the
  // tap beyond it. That column and luma column 44 carry values far from their neighbours.
  task automatic test_yuv_odd_edge(input bit sited);
    hmat_t h;
    localparam int WIDTH = 45;
    localparam int HEIGHT = 37;
    localparam int PITCH = 128;
    int bt709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};
    int last_chroma = (WIDTH + 1) / 2 - 1;
    int on_last = 0;
    int clamped = 0;
    int on_last_luma = 0;
    watchdog_cycles = 400_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    yuv_fill(YUV_LUMA, YUV_CHROMA, PITCH, WIDTH, HEIGHT);
    for (int j = 0; j < HEIGHT; j++) begin
      slr_tb_mem_pkg::write16(YUV_LUMA + longint'(j) * PITCH + 2 * (WIDTH - 1),
                              16'((200 + 17 * (j % 5)) << 6));
    end
    for (int j = 0; j < (HEIGHT + 1) / 2; j++) begin
      slr_tb_mem_pkg::write32(YUV_CHROMA + longint'(j) * PITCH + 4 * last_chroma,
                              (32'(120 + 9 * (j % 4)) << 22) | (32'(900 - 11 * (j % 3)) << 6));
    end
    env.yuv_setup(bt709, 64, 512, sited, sited);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h62), .prot(NONSECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(YUV420), .base(YUV_LUMA), .pitch(PITCH),
               .w(WIDTH), .h(HEIGHT), .chroma(YUV_CHROMA), .border(32'hFF20_80E0));
    make_homography(h, 3.0, 0.25, 32.0, 32.0, 40.0, 18.5);
    pose_write(.eye(LEFT), .h(h), .layer(0));

    // count samples on the last columns with the model
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        for (int c = 0; c < 3; c++) begin
          bit border;
          int u;
          int v;
          int uc;
          int vc;
          int i0;
          int j0;
          int weight[4];
          slr_ref_pkg::sample_uv(env.active_cfg[0], 0, 2 * x + 1, 2 * y + 1, c, border, u, v);
          if (border || u < 0 || u > 1024 * WIDTH || v < 0 || v > 1024 * HEIGHT) continue;
          slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
          if (i0 == WIDTH - 1 || (i0 == WIDTH - 2 && weight[1] + weight[3] != 0)) begin
            on_last_luma++;
          end
          uc = (u + 512 * int'(sited)) >>> 1;
          vc = (v + 512 * int'(sited)) >>> 1;
          slr_ref_pkg::bilinear_taps(uc, vc, i0, j0, weight);
          if (i0 == last_chroma || (i0 == last_chroma - 1 && weight[1] + weight[3] != 0)) begin
            on_last++;
          end
          if (i0 == last_chroma && weight[1] + weight[3] != 0) begin
            clamped++;
          end
        end
      end
    end
    note($sformatf("%0d samples weigh chroma column %0d, %0d of them clamp the tap beyond it, %0d weigh luma column %0d",
                   on_last, last_chroma, clamped, on_last_luma, WIDTH - 1));
    env.checks_done++;
    // With centred chroma the tap beyond the last column only weighs in past the layer's edge,
    // where the sample is border, so only the co-sited case must clamp.
    if (on_last == 0 || (sited && clamped == 0) || on_last_luma == 0) begin
      env.check_fail("the pose does not sample the last chroma and luma columns");
    end

    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 2));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 1));
  endtask

  // ---------------------------------------------------------------------------
  // context reset with reads interleaved out of order

  typedef struct {
    longint unsigned issued;
    int              user;
    longint unsigned addr;
  } corner_read_t;

  corner_read_t    corner_reads[16][$];
  int              corner_sid[2] = '{-1, -1};
  bit              corner_window = 1'b0;
  longint unsigned corner_request = 0;
  int unsigned     corner_overtakes[2] = '{0, 0};
  int unsigned     corner_returned[2] = '{0, 0};
  longint unsigned corner_last_old = 0;

  // Count reads of a stream in flight that were issued before a cycle, or only those issued
  // at or before the reset request.
  function automatic int corner_in_flight(input int sid, input longint unsigned limit,
                                          input bit old_only);
    int count = 0;
    for (int i = 0; i < 16; i++) begin
      foreach (corner_reads[i][k]) begin
        if (corner_reads[i][k].user == sid && corner_reads[i][k].issued < limit
            && (!old_only || corner_reads[i][k].issued <= corner_request)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Reads of context 1's texture are fast in odd 32-byte columns of a row and slow in even ones.
  function automatic bit corner_fast(input longint unsigned addr);
    return addr >= ISO_TEX_B && addr < ISO_TEX_B + 384 * 49 && ((addr - ISO_TEX_B) % 384) / 32 % 2 == 1;
  endfunction

  // A fast read of a stream at the head of its ID, so nothing holds its early return, and a
  // slow read of the stream in flight.
  function automatic bit corner_mixed(input int sid);
    bit fast_head = 1'b0;
    bit slow = 1'b0;
    for (int i = 0; i < 16; i++) begin
      if (corner_reads[i].size() != 0 && corner_reads[i][0].user == sid &&
          corner_fast(corner_reads[i][0].addr)) begin
        fast_head = 1'b1;
      end
      foreach (corner_reads[i][k]) begin
        if (corner_reads[i][k].user == sid && !corner_fast(corner_reads[i][k].addr)) begin
          slow = 1'b1;
        end
      end
    end
    return fast_head && slow;
  endfunction

  // Inside the window, a response of stream 0 overtakes a read of stream 1 from before the
  // request, or such a read of stream 1 overtakes one of stream 0, when the other read was
  // issued earlier and is still in flight.
  always @(posedge clk) begin
    corner_read_t r;
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        corner_reads[i].delete();
      end
    end else begin
      if (rvalid && rready && rlast && corner_reads[rid].size() != 0) begin
        r = corner_reads[rid].pop_front();
        if (corner_window && r.user == corner_sid[0]) begin
          corner_returned[0]++;
          if (corner_in_flight(corner_sid[1], r.issued, 1'b1) != 0) begin
            corner_overtakes[0]++;
          end
        end
        if (corner_window && r.user == corner_sid[1] && r.issued <= corner_request) begin
          corner_returned[1]++;
          corner_last_old = cycle;
          if (corner_in_flight(corner_sid[0], r.issued, 1'b0) != 0) begin
            corner_overtakes[1]++;
          end
        end
      end
      if (arvalid && arready) begin
        r.issued = cycle;
        r.user = int'(aruser);
        r.addr = longint'(araddr);
        corner_reads[arid].push_back(r);
      end
    end
  end

  // Context 1 is reset in the cold first frame with reads of both contexts in flight. Context 0
  // reads at 200 to 300 cycles and context 1 at 20 to 60 or 450 to 550 by column, and the
  // request waits for a fast read of context 1 at the head of its ID beside a slow one, so
  // responses of the two contexts cross both ways during the drain.
  task automatic test_ctx_reset_interleave();
    hmat_t h;
    int unsigned exp_pix[];
    bit exp_prot[];
    longint unsigned t_request;
    longint unsigned t_done;
    int f_request;
    int f_done;
    int old_reads;
    int other_reads;
    bit seen;
    localparam bit [7:0] SID0 = 8'h44;
    localparam bit [7:0] SID1 = 8'h45;
    watchdog_cycles = 500_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(300, 200, 100));
    env.fill_texture(RGBA8, ISO_TEX_A, 384, 80, 80, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, 384, 80, 48, 2);
    mem.set_latency(200, 300);
    for (longint unsigned addr = ISO_TEX_B; addr < ISO_TEX_B + 384 * 49; addr += 32) begin
      if (corner_fast(addr)) begin
        mem.add_read_latency(addr, addr + 31, 20, 60);
      end else begin
        mem.add_read_latency(addr, addr + 31, 450, 550);
      end
    end
    ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(SID1), .prot(NONSECURE), .fill(32'hFF00_FF00));
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h4);
    corner_sid[0] = SID0;
    corner_sid[1] = SID1;

    // context 1's layer covers rows 32 to 63 over context 0's
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(384), .w(80), .h(80));
    layer_bind(1, .eye(LEFT), .layer(1), .base(ISO_TEX_B), .pitch(384), .w(80), .h(48),
               .border(32'h8080_8080));
    make_homography(h, 5.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -8.0, 1.2, 32.0, 48.0, 40.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(0), .y0(32), .x1(64), .y1(64));

    // wait for a moment with several reads of each context in flight
    run_frames(0);
    while (!(mem.outstanding_user[SID1] >= 4 && mem.outstanding_user[SID0] >= 4 &&
             corner_mixed(SID1))) begin
      @(posedge clk);
      if (frames_of(0) > 0) begin
        env.check_fail("no moment in the first frame with four reads of each context in flight and fast and slow reads of ctx 1");
        return;
      end
    end

    // request the reset and follow the responses until RESET_DONE
    f_request = frames_of(0);
    apb.write(env.caddr(1, C_RESET), 32'h1);
    t_request = cycle;
    corner_request = cycle;
    corner_window = 1'b1;
    old_reads = corner_in_flight(SID1, cycle + 1, 1'b1);
    other_reads = corner_in_flight(SID0, cycle + 1, 1'b0);
    note($sformatf("C_RESET of ctx 1 at cycle %0d with %0d of its reads and %0d of ctx 0 in flight",
                   t_request, old_reads, other_reads));
    iso_wait_irq(1, 100_000, seen);
    t_done = cycle;
    corner_window = 1'b0;
    f_done = frames_of(0);
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 1 raised no RESET_DONE interrupt");
      return;
    end
    note($sformatf("RESET_DONE %0d cycles after the request, %0d after the last response owed",
                   t_done - t_request, t_done - corner_last_old));
    note($sformatf("in the drain: %0d old reads of ctx 1 and %0d reads of ctx 0 returned",
                   corner_returned[1], corner_returned[0]));
    note($sformatf("ctx 0 overtook an old read of ctx 1 %0d times, and old reads of ctx 1 overtook ctx 0 %0d times",
                   corner_overtakes[0], corner_overtakes[1]));

    // the drain must cross responses both ways and end after the last one owed
    if (old_reads == 0 || corner_returned[1] == 0) begin
      env.check_fail("no read of ctx 1 from before the request returned during the drain");
    end
    if (corner_returned[0] == 0) begin
      env.check_fail("ctx 0 completed no read while ctx 1 was reset");
    end
    if (corner_overtakes[0] == 0 || corner_overtakes[1] == 0) begin
      env.check_fail("the responses of the two contexts did not cross in both directions");
    end
    if (corner_in_flight(SID1, t_done - 1, 1'b1) != 0) begin
      env.check_fail($sformatf("RESET_DONE with %0d reads of ctx 1 from before the request in flight",
                               corner_in_flight(SID1, t_done - 1, 1'b1)));
    end
    iso_expect(env.caddr(1, C_STATUS), 32'h1, 32'hF, "ctx 1 C_STATUS after the reset");
    iso_expect(env.caddr(1, C_IRQ_STATUS), 32'h4, 32'h7, "ctx 1 C_IRQ_STATUS after the reset");
    iso_expect(env.caddr(0, C_IRQ_STATUS), 32'h0, 32'h7, "ctx 0 C_IRQ_STATUS");
    iso_expect(env.caddr(0, C_STATUS), 32'h1, 32'hF, "ctx 0 C_STATUS");
    env.reg_write(env.caddr(1, C_IRQ_STATUS), 32'h4);

    // New contents for ctx 1, so a line kept across the reset shows the old texels.
    env.fill_texture(RGBA8, ISO_TEX_B, 384, 80, 48, 0);

    // rows of ctx 0 alone are untouched in every frame, and the whole frame is right later
    iso_wait_frames(0, f_done + 3);
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    for (int f = f_request; f <= f_done; f++) begin
      void'(compare_frame(0, f, exp_pix, exp_prot, TOL, 0, 32));
    end
    iso_check_filled(0, f_done + 1, exp_pix, exp_prot);
    void'(compare_frame(0, f_done + 2, exp_pix, exp_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // mesh frames against the floating-point model

  // Run a mesh layer as in top_mesh_ca, check the frames bit-exact and dump the last one for
  // the floating-point comparison after the run.
  task automatic test_mesh_float(input bit lateral);
    real scale[3] = '{1.02, 1.0, 0.98};
    real dx[3] = '{0.0, 0.0, 0.0};
    real dy[3] = '{0.0, 0.0, 0.0};
    watchdog_cycles = 300_000;
    if (lateral) begin
      scale = '{1.0, 1.0, 1.0};
      dx = '{1.5, 0.0, -2.0};
      dy = '{1.0, 0.0, -1.25};
      mesh_barrel(MESH0, 64, 64, 0.0, scale, dx, dy);
    end else begin
      mesh_barrel(MESH0, 64, 64, 0.12, scale, dx, dy);
    end
    mesh_single_setup(64, 64, MESH0);
    run_frames(3, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 2));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 1));
    float_dump("frame", LEFT);
  endtask

  // ---------------------------------------------------------------------------
  // warp-mode change with its pose

  // Mode of a finished frame of eye 0: 1 mesh, 0 homography, -1 neither wholly.
  task automatic warp_frame_mode(input int frame, input int unsigned pix_mesh[],
                                 input bit prot_mesh[], input int unsigned pix_homography[],
                                 input bit prot_homography[], output int mode);
    while (frames_of(0) <= frame) begin
      @(posedge clk);
    end
    mode = mesh_frame_class(0, frame, pix_homography, prot_homography, pix_mesh, prot_mesh);
  endtask

  // Mode of each 16-line slice of a held frame: M mesh, H homography, ? neither.
  function automatic string warp_slices(input int frame, input int unsigned pix_mesh[],
                                        input bit prot_mesh[], input int unsigned pix_homography[],
                                        input bit prot_homography[]);
    string modes = "";
    for (int row = 0; row < 64; row += 16) begin
      int miss_mesh = compare_frame(0, frame, pix_mesh, prot_mesh, TOL, row, row + 16, 1'b1);
      int miss_homography = compare_frame(0, frame, pix_homography, prot_homography, TOL, row,
                                          row + 16, 1'b1);
      modes = {modes, miss_mesh == 0 ? "M" : (miss_homography == 0 ? "H" : "?")};
    end
    return modes;
  endfunction

  // Switch layer 0 of eye 0 to the other warp mode with its own pose and rectangle, the
  // binding commit first, once the sink reaches a line of a frame.
  task automatic warp_switch(input bit to_mesh, input int line, input hmat_t h, input int rect[4],
                             output int frame, output int first_new);
    logic [31:0] status;
    bit pending;
    while (sink0.line != line) begin
      @(posedge clk);
    end
    frame = frames_of(0);
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(320), .w(80), .h(80),
               .mesh(to_mesh ? MESH0 : 0), .warp(to_mesh ? MESH : HOMOGRAPHY),
               .border(32'hFF30_A050));
    reg_read(env.gaddr(G_STATUS), status);
    pending = status[1];
    pose_write(.eye(LEFT), .h(h), .layer(0), .x0(rect[0]), .y0(rect[1]), .x1(rect[2]),
               .y1(rect[3]));
    apb_flush();
    note($sformatf("to %s: commits requested from sink line %0d to %0d of frame %0d, BIND_PENDING0 %0b",
                   to_mesh ? "mesh" : "homography", line, sink0.line, frame, pending));
    env.checks_done++;
    if (frames_of(0) != frame) begin
      env.check_fail("the requests ran past the end of their frame");
    end
    if (!pending) begin
      env.check_fail("STATUS.BIND_PENDING0 reads 0 after the binding commit request");
    end

    // Follow the pending bit to the frame commit point. The sink then shows the frame before
    // the new one, or waits in blanking for the new one.
    first_new = -1;
    for (int poll = 0; poll < 1000 && first_new < 0; poll++) begin
      reg_read(env.gaddr(G_STATUS), status);
      if (!status[1]) begin
        first_new = frames_of(0) + ((int'(sink0.state) == 1 || int'(sink0.state) == 4) ? 0 : 1);
      end else begin
        wait_cycles(16);
      end
    end
    note($sformatf("BIND_PENDING0 fell with sink line %0d of frame %0d, so frame %0d is the first new one",
                   sink0.line, frames_of(0), first_new));
  endtask

  // A layer switches between mesh and homography mode eight times, with a new pose and
  // rectangle each time, the requests placed in each slice of a frame in turn. Some land in
  // the slice before the frame commit point and some in the slice after it. Because the pose
  // commit requested while the binding commit is pending is taken with it, the frame of the
  // requests is wholly the old mode, the frame after the fall of STATUS.BIND_PENDING0 is the
  // first in the new mode, and no frame mixes them.
  task automatic test_warp_mode_commit();
    hmat_t h_mesh;
    hmat_t h_homography;
    ref_eye_t cfg_mesh;
    ref_eye_t cfg_homography;
    int unsigned pix_mesh[];
    bit prot_mesh[];
    int unsigned pix_homography[];
    bit prot_homography[];
    int rect_mesh[4] = '{0, 0, 64, 64};
    int rect_homography[4] = '{8, 4, 56, 60};
    int lines[4] = '{4, 20, 36, 52};
    int frame;
    int first_new;
    int mode[3];
    int taken[2] = '{0, 0};
    watchdog_cycles = 1_000_000;

    // start in mesh mode
    mesh_reference_barrel(MESH0, 64, 64);
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.fill_texture(RGBA8, TEX0, 320, 80, 80, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h58), .prot(NONSECURE), .out_cap(48));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(320), .w(80), .h(80),
               .mesh(MESH0), .warp(MESH), .border(32'hFF30_A050));
    make_homography(h_mesh, 4.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    make_homography(h_homography, -6.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h_mesh));

    // model both modes
    cfg_mesh = env.shadow_cfg[0];
    cfg_homography = cfg_mesh;
    cfg_homography.layer[0].mesh_mode = 1'b0;
    cfg_homography.layer[0].mesh_base = 0;
    cfg_homography.layer[0].h = h_homography;
    cfg_homography.layer[0].x0 = rect_homography[0];
    cfg_homography.layer[0].y0 = rect_homography[1];
    cfg_homography.layer[0].x1 = rect_homography[2];
    cfg_homography.layer[0].y1 = rect_homography[3];
    env.render(0, cfg_mesh, pix_mesh, prot_mesh);
    env.render(0, cfg_homography, pix_homography, prot_homography);

    run_frames(2);
    warp_frame_mode(frames_of(0) - 1, pix_mesh, prot_mesh, pix_homography, prot_homography,
                    mode[0]);
    env.checks_done++;
    if (mode[0] != 1) begin
      env.check_fail("the warm frame is not the mesh frame of the model");
    end

    // switch at each line in each direction
    for (int i = 0; i < 8; i++) begin
      bit to_mesh = (i % 2) == 1;
      int line = lines[i / 2];
      string what = $sformatf("switch %0d to %s at line %0d", i, to_mesh ? "mesh" : "homography",
                              line);
      if (to_mesh) begin
        warp_switch(1'b1, line, h_mesh, rect_mesh, frame, first_new);
      end else begin
        warp_switch(1'b0, line, h_homography, rect_homography, frame, first_new);
      end
      for (int k = 0; k < 3; k++) begin
        warp_frame_mode(frame + k, pix_mesh, prot_mesh, pix_homography, prot_homography, mode[k]);
      end
      note($sformatf("%s: frames %0d to %0d are %0d %0d %0d (1 mesh, 0 homography, -1 mixed)",
                     what, frame, frame + 2, mode[0], mode[1], mode[2]));

      // old, then new from the frame that the pending bit names
      env.checks_done++;
      if (mode[0] != int'(!to_mesh) || mode[2] != int'(to_mesh) ||
          mode[1] != int'(first_new == frame + 1 ? to_mesh : !to_mesh) ||
          (first_new != frame + 1 && first_new != frame + 2)) begin
        env.check_fail($sformatf("%s: frames %0d to %0d are not old, then wholly new", what,
                                 frame, frame + 2));
        for (int k = 0; k < 3; k++) begin
          note($sformatf("%s: slices of frame %0d: %s", what, frame + k,
                         warp_slices(frame + k, pix_mesh, prot_mesh, pix_homography,
                                     prot_homography)));
        end
      end else begin
        taken[mode[1] == int'(to_mesh) ? 0 : 1]++;
      end
    end
    note($sformatf("%0d switches took effect in the next frame and %0d in the one after",
                   taken[0], taken[1]));
  endtask

  // ---------------------------------------------------------------------------
  // slow best-effort writeback of a mesh layer

  // Both eyes show a mesh layer while a best-effort context held to 400 bytes/us writes back
  // eye 0, so each of its tiles fetches vertices at that rate. No display beat may be filled
  // from the warm frame before the job on, and every frame and the written image must equal
  // the model.
  task automatic test_mesh_be_slow();
    hmat_t h;
    int unsigned exp_pix[2][];
    bit exp_prot[2][];
    logic [31:0] data;
    bit done = 1'b0;
    int frames_run = 0;
    localparam longint unsigned DST = WB_IMAGES;
    watchdog_cycles = 2_000_000;

    // two mesh layers of two real-time contexts
    mesh_reference_barrel(MESH0, 64, 64);
    mesh_reference_barrel(MESH1, 64, 64);
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 80, 40));
    env.fill_texture(RGBA8, TEX0, 320, 80, 80, 2);
    env.fill_texture(RGBA8, TEX1, 320, 80, 80, 0);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h5A), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h5B), .prot(NONSECURE), .out_cap(48));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(320), .w(80), .h(80),
               .mesh(MESH0), .warp(MESH), .border(32'hFF30_A050));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(320), .w(80),
               .h(80), .mesh(MESH1), .warp(MESH), .border(32'hFF50_30A0));
    make_homography(h, 4.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -5.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(RIGHT), .h(h));

    // the slow best-effort writer
    wb_job_ctx(2, 8'h5C, NONSECURE, .rate(400), .depth(1024), .out_cap(8));
    env.render(0, env.active_cfg[0], exp_pix[0], exp_prot[0]);
    env.render(1, env.active_cfg[1], exp_pix[1], exp_prot[1]);
    // a warm frame without the job must be whole
    run_frames(2);
    for (int e = 0; e < 2; e++) begin
      void'(compare_frame(e, frames_of(e) - 1, exp_pix[e], exp_prot[e], TOL));
    end
    wb_submit(2, LEFT, FULL, RGBA8, DST, 256, 16'h300);
    note("writeback of eye 0 submitted at 400 bytes/us");

    // every frame while the job runs, and one after it
    while (frames_run < 16) begin
      run_frames(1);
      frames_run++;
      for (int e = 0; e < 2; e++) begin
        void'(compare_frame(.eye(e), .frame(frames_of(e) - 1), .exp_pix(exp_pix[e]), .exp_prot(exp_prot[e]),
                            .tol_lsb(TOL), .fill_tag("underrun")));
      end
      if (done) begin
        break;
      end
      reg_read(env.caddr(2, C_RING_CONS), data);
      done = (data[15:0] == 16'd1);
    end
    note($sformatf("job done %0b after %0d frames", done, frames_run));
    env.checks_done++;
    if (!done) begin
      env.check_fail($sformatf("the writeback job did not complete in %0d frames", frames_run));
      return;
    end
    wb_check_done(2, 1, 64, 64, "slow mesh job");
    void'(env.check_wb_image("slow mesh job", env.active_cfg[0], FULL, RGBA8, 2, DST, 256,
                             WB_GUARD));
  endtask

  // ---------------------------------------------------------------------------

  task automatic run_corner_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_w_zero": test_w_zero(32'h0000_0000);
      "top_w_zero_negative_thresh": test_w_zero(32'h8000_0000);
      "top_bank_straddle": test_bank_straddle();
      "top_pose_write_last_cycle": test_pose_write_last_cycle();
      "top_offpanel_edges": test_offpanel_edges();
      "top_yuv420_odd_edge": test_yuv_odd_edge(1'b0);
      "top_yuv420_odd_edge_sited": test_yuv_odd_edge(1'b1);
      "top_ctx_reset_interleave": test_ctx_reset_interleave();
      "top_mesh_float": test_mesh_float(1'b0);
      "top_mesh_ca_float": test_mesh_float(1'b1);
      "top_warp_mode_commit": test_warp_mode_commit();
      "top_mesh_be_slow": test_mesh_be_slow();
      default: found = 1'b0;
    endcase
  endtask
