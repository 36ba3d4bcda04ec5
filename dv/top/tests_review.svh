// Review-fault tests

  localparam longint unsigned REV_TEX0 = 40'h86_0000_0000;
  localparam longint unsigned REV_TEX1 = 40'h86_1000_0000;
  localparam longint unsigned REV_TEX1B = 40'h86_2000_0000;
  localparam longint unsigned REV_TEX2 = 40'h86_3000_0000;
  localparam longint unsigned REV_TEX3 = 40'h86_4000_0000;
  localparam longint unsigned REV_MESH1 = 40'h81_0060_0000;
  localparam longint unsigned REV_MESH2 = 40'h81_0070_0000;
  localparam longint unsigned REV_RING = 40'h72_0000_0000;
  localparam longint unsigned REV_DST = 40'h92_0000_0000;
  localparam int REV_PANEL = 64;
  localparam int REV_SLICE = 16;

  // ---------------------------------------------------------------------------
  // port monitors

  // reads of one stream into one address range, and their last beats
  int              rev_watch_sid = -1;
  longint unsigned rev_watch_lo = 0;
  longint unsigned rev_watch_hi = 0;
  int unsigned     rev_watch_issued = 0;
  int unsigned     rev_watch_answered = 0;
  longint unsigned rev_watch_first = 0;
  bit              rev_watch_id[16][$];

  // interrupt rises of each context, and read bytes of each stream
  logic [7:0]      rev_irq_r = '0;
  longint          rev_irq_rise[8] = '{default: -1};
  longint unsigned rev_rd_bytes[256] = '{default: 0};

  always @(posedge clk) begin
    bit hit;
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        rev_watch_id[i].delete();
      end
      rev_irq_r <= '0;
    end else begin
      if (rvalid && rready && rlast && rev_watch_id[rid].size() != 0) begin
        if (rev_watch_id[rid].pop_front()) begin
          rev_watch_answered++;
        end
      end
      if (arvalid && arready) begin
        hit = int'(aruser) == rev_watch_sid && araddr >= rev_watch_lo && araddr <= rev_watch_hi;
        rev_watch_id[arid].push_back(hit);
        rev_rd_bytes[aruser] += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
        if (hit) begin
          if (rev_watch_issued == 0) begin
            rev_watch_first = cycle;
          end
          rev_watch_issued++;
        end
      end
      for (int c = 0; c < 8; c++) begin
        if (ctx_irq[c] && !rev_irq_r[c] && rev_irq_rise[c] < 0) begin
          rev_irq_rise[c] = longint'(cycle);
        end
      end
      rev_irq_r <= ctx_irq;
    end
  end

  function automatic void rev_watch(input int sid, input longint unsigned lo,
                                    input longint unsigned hi);
    rev_watch_sid = sid;
    rev_watch_lo = lo;
    rev_watch_hi = hi;
    rev_watch_issued = 0;
    rev_watch_answered = 0;
    rev_watch_first = 0;
  endfunction

  function automatic void rev_irq_clear();
    for (int c = 0; c < 8; c++) begin
      rev_irq_rise[c] = -1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // issue order and splits

  // One entry per quad in the order the engine issues it, with the slot
  // group it belongs to. Quads of one group share a homography slot.
  typedef struct {
    int x;
    int y;
    int group;
  } rev_quad_t;

  typedef struct {
    int first;
    int second;
    int both;
    int neither;
    int fills;
    int late_first;
    int mixed_groups;
    int split;
  } rev_split_t;

  // Display quads of one eye: row pairs top to bottom, groups of three
  // quads left to right.
  function automatic void rev_display_order(input int width, input int height,
                                            output rev_quad_t order[$]);
    rev_quad_t q;
    order.delete();
    for (int qy = 0; qy < height / 2; qy++) begin
      for (int qx = 0; qx < width / 2; qx++) begin
        q.x = 2 * qx;
        q.y = 2 * qy;
        q.group = qy * 1000 + qx / 3;
        order.push_back(q);
      end
    end
  endfunction

  // Writeback quads: 16 x 16 tiles in raster order, row pairs of a tile,
  // groups at tile columns 0, 6 and 12. With per_quad set each quad is a
  // group of its own, as for a layer in mesh mode.
  function automatic void rev_wb_order(input int width, input int height, input bit per_quad,
                                       output rev_quad_t order[$]);
    rev_quad_t q;
    int group = 0;
    order.delete();
    for (int ty = 0; ty < height; ty += 16) begin
      for (int tx = 0; tx < width; tx += 16) begin
        for (int row = 0; row < 16 && ty + row < height; row += 2) begin
          for (int g = 0; g < 16; g += 6) begin
            for (int k = 0; k < 3; k++) begin
              int x = tx + g + 2 * k;
              if (g + 2 * k < 16 && x < width) begin
                q.x = x;
                q.y = ty + row;
                q.group = per_quad ? group * 3 + k : group;
                order.push_back(q);
              end
            end
            group++;
          end
        end
      end
    end
  endfunction

  // Classify each quad as the first image, the second, both or neither, and
  // each group as one class. The first image must end at one group in issue
  // order. Fill beats of a display frame are counted apart.
  function automatic rev_split_t rev_split(input int unsigned seen[], input int unsigned first[],
                                           input int unsigned second[], input int width,
                                           input rev_quad_t order[$], input bit display);
    rev_split_t r;
    int group_class[int];
    bit second_seen = 1'b0;
    r.first = 0;
    r.second = 0;
    r.both = 0;
    r.neither = 0;
    r.fills = 0;
    r.late_first = 0;
    r.mixed_groups = 0;
    r.split = order.size();
    foreach (order[n]) begin
      bit is_first = 1'b1;
      bit is_second = 1'b1;
      bit filled = 1'b0;
      int kind;
      for (int p = 0; p < 4; p++) begin
        int i = (order[n].y + p / 2) * width + order[n].x + p % 2;
        if (display && seen[i] == env.underrun_color && seen[i ^ 1] == env.underrun_color) begin
          filled = 1'b1;
        end
        is_first &= (seen[i] == first[i]);
        is_second &= (seen[i] == second[i]);
      end
      if (filled) begin
        r.fills++;
        continue;
      end
      if (is_first && is_second) begin
        r.both++;
        continue;
      end
      if (!is_first && !is_second) begin
        r.neither++;
        if (r.neither <= 4) begin
          $display("  quad (%0d,%0d), issue position %0d, equals neither image", order[n].x,
                   order[n].y, n);
        end
        continue;
      end
      kind = is_first ? 1 : 2;
      if (group_class.exists(order[n].group) && group_class[order[n].group] != kind) begin
        r.mixed_groups++;
      end
      group_class[order[n].group] = kind;
      if (is_first) begin
        r.first++;
        if (second_seen) begin
          r.late_first++;
        end
      end else begin
        r.second++;
        if (!second_seen) begin
          r.split = n;
        end
        second_seen = 1'b1;
      end
    end
    return r;
  endfunction

  // Fail on every way a split can break the rule that the first image ends
  // at one group in issue order.
  function automatic void rev_split_check(input string what, input rev_split_t r,
                                          input bit fills_allowed);
    env.checks_done++;
    note($sformatf("%s: %0d quads of the first image, %0d of the second, %0d of both, %0d of neither, %0d filled, split at issue position %0d",
                   what, r.first, r.second, r.both, r.neither, r.fills, r.split));
    if (r.neither != 0) begin
      env.check_fail($sformatf("%s: %0d quads equal neither image", what, r.neither));
    end
    if (r.late_first != 0) begin
      env.check_fail($sformatf("%s: %0d quads of the first image come after the second began",
                               what, r.late_first));
    end
    if (r.mixed_groups != 0) begin
      env.check_fail($sformatf("%s: %0d groups mix both images", what, r.mixed_groups));
    end
    if (r.fills != 0 && !fills_allowed) begin
      env.check_fail($sformatf("%s: %0d quads of underrun fill", what, r.fills));
    end
  endfunction

  // words of a writeback image in memory
  function automatic void rev_wb_words(input longint unsigned dst, input int pitch, input int width,
                                       input int height, output int unsigned words[]);
    words = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        words[y * width + x] = slr_tb_mem_pkg::read32(dst + longint'(y) * pitch + 4 * x);
      end
    end
  endfunction

  // Check that a context carries no fault and is not halted.
  task automatic rev_no_fault(input int ctx, input string what);
    logic [31:0] status;
    logic [31:0] code;
    reg_read(env.caddr(ctx, C_STATUS), status);
    reg_read(env.caddr(ctx, C_FAULT_CODE), code);
    env.checks_done++;
    if (status[CSTAT_HALTED] || code[3:0] != 4'h0) begin
      env.check_fail($sformatf("%s: ctx %0d C_STATUS 0x%0h, C_FAULT_CODE 0x%0h, expected no fault",
                               what, ctx, status, code));
    end
  endtask

  // Count underrun beats of both outputs.
  function automatic int rev_fill_now();
    return int'(sink0.underrun_beats + sink1.underrun_beats);
  endfunction

  // Compare every frame that completed since the last call with a fixed
  // expected frame per eye.
  int unsigned rev_exp_pix[2][];
  bit          rev_exp_prot[2][];
  int          rev_checked[2] = '{0, 0};

  function automatic void rev_expect_now(input bit [1:0] eyes);
    for (int e = 0; e < 2; e++) begin
      if (eyes[e]) begin
        env.render(e, env.active_cfg[e], rev_exp_pix[e], rev_exp_prot[e]);
        rev_checked[e] = frames_of(e);
      end
    end
  endfunction

  function automatic int rev_check_frames(input bit [1:0] eyes);
    int failed = 0;
    for (int e = 0; e < 2; e++) begin
      while (eyes[e] && rev_checked[e] < frames_of(e)) begin
        if (compare_frame(e, rev_checked[e], rev_exp_pix[e], rev_exp_prot[e], TOL) != 0) begin
          failed++;
        end
        rev_checked[e]++;
      end
    end
    return failed;
  endfunction

  // ---------------------------------------------------------------------------
  // binding commit of one context and pose commits of the eye

  localparam int POSE_FRAMES = 6;
  localparam int POSE_SLICES = REV_PANEL / REV_SLICE;
  localparam int POSE_LEAD_LINES = 12;

  function automatic void rev_pose(input int k, output hmat_t h);
    make_homography(h, 2.0 + 1.5 * k, 1.0 + 0.01 * k, 32.0, 32.0, 48.0, 48.0);
  endfunction

  // Wait until the sink scans a line of a frame, or has passed it.
  task automatic rev_wait_line(input int frame, input int line);
    while (frames_of(0) < frame || (frames_of(0) == frame && !(iso_mid_frame(0) && sink0.line >= line)))
        begin
      @(posedge clk);
    end
  endtask

  // Context 1 swaps the buffer of its layer once a frame, so its binding
  // commit is pending for most of every frame, while the pose of layer 0 is
  // committed once a slice, 12 lines ahead of the slice's first line. Each
  // slice of each frame is matched against every pose and buffer it may show.
  task automatic test_rev_bind_pose();
    hmat_t h;
    int base;
    int checked = 0;
    int old = 0;
    int lag_most = 0;
    int fill_start;
    string summary = "";
    watchdog_cycles = 400_000;

    panel_setup(REV_PANEL, REV_PANEL);
    env.bg_color(LEFT, pix_word(50, 90, 130));
    env.fill_texture(RGBA8, REV_TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, REV_TEX1, 256, 48, 48, 0);
    env.fill_texture(RGBA8, REV_TEX1B, 256, 48, 48, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h51), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REV_TEX0), .pitch(384), .w(96),
               .h(96));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(REV_TEX1), .pitch(256), .w(48),
               .h(48), .border(32'hFF20_4060));
    env.add_rd_range(REV_TEX1B, 256 * 49, 1, LEFT, "slot 1 second buffer");
    make_homography(h, -6.0, 0.9, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(8), .y0(8), .x1(56), .y1(56));
    rev_pose(0, h);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    run_frames(1);

    // one swap and four pose commits a frame, each frame checked once it is out
    base = frames_of(0);
    fill_start = rev_fill_now();
    for (int f = 0; f <= POSE_FRAMES; f++) begin
      int frame = base + f;
      longint unsigned buffer = (f % 2 == 0) ? REV_TEX1B : REV_TEX1;

      rev_wait_line(frame, 2);
      env.reg_write(env.bind_addr(1, 1, B_BASE_LO), buffer[31:0]);
      env.reg_write(env.bind_addr(1, 1, B_BASE_HI), 32'(buffer[39:32]));
      env.reg_write(env.caddr(1, C_BIND_COMMIT), 32'h1);
      note($sformatf("frame %0d: ctx 1 swaps to 0x%010h", frame, buffer));
      if (f > 0) begin
        rev_pose_frame(frame - 1, base, checked, old, lag_most, summary);
      end
      for (int s = 1; s <= POSE_SLICES; s++) begin
        rev_wait_line(frame, REV_SLICE * s - POSE_LEAD_LINES);
        rev_pose(POSE_SLICES * (f + 1) + s - POSE_SLICES, h);
        pose_write(.eye(LEFT), .h(h), .layer(0));
      end
    end
    rev_wait_line(base + POSE_FRAMES + 1, 2);
    rev_pose_frame(base + POSE_FRAMES, base, checked, old, lag_most, summary);

    env.checks_done++;
    note($sformatf("pose used by each slice against the pose due (0 on time, n poses late): %s",
                   summary));
    $display("slices with an old pose: %0d of %0d, at most %0d poses late, %0d underrun beats",
             old, checked, lag_most, rev_fill_now() - fill_start);
    if (old != 0) begin
      env.check_fail($sformatf("%0d of %0d slices used an old pose beside a context that swaps its buffer each frame; a pose commit must be used from the next slice start (target 2)",
                               old, checked));
    end
    if (rev_fill_now() != fill_start) begin
      env.check_fail($sformatf("%0d underrun beats after the cold frame", rev_fill_now() -
                               fill_start));
    end
  endtask

  // Match every slice of one frame against the poses of its frame and the
  // last of the frame before, over both buffers of layer 1.
  task automatic rev_pose_frame(input int frame, input int base, inout int checked, inout int old,
                                inout int lag_most, inout string summary);
    int unsigned seen[];
    int unsigned pix[];
    bit prot[];
    ref_eye_t cfg = env.active_cfg[0];
    int first_k = POSE_SLICES * (frame - base) - 1;
    int buffer_of_frame = -1;
    string bands = "";

    if (!sink0.get_frame(frame, seen)) begin
      env.check_fail($sformatf("frame %0d is not held by the sink", frame));
      return;
    end
    for (int s = 0; s < POSE_SLICES; s++) begin
      int due = POSE_SLICES * (frame - base) + s;
      int used = -1;
      int used_buffer = -1;
      int hits = 0;
      for (int k = first_k; k <= due + 1; k++) begin
        for (int b = 0; b < 2; b++) begin
          int result;
          rev_pose(k, cfg.layer[0].h);
          cfg.layer[1].base = (b == 0) ? REV_TEX1 : REV_TEX1B;
          env.render(0, cfg, pix, prot);
          result = env.compare_frame(0, frame, seen, pix, prot, TOL, REV_SLICE * s,
                                     REV_SLICE * s + REV_SLICE, 1'b1, 1'b1);
          if (result == 0 || result == -2) begin
            hits++;
            used = k;
            used_buffer = b;
          end
        end
      end
      checked++;
      env.checks_done++;
      if (hits != 1) begin
        bands = {bands, "?"};
        env.check_fail($sformatf("frame %0d slice %0d hits %0d of the poses and buffers it may show",
                                 frame, s, hits));
        continue;
      end
      if (buffer_of_frame >= 0 && buffer_of_frame != used_buffer) begin
        env.check_fail($sformatf("frame %0d changes buffer at slice %0d", frame, s));
      end
      buffer_of_frame = used_buffer;
      bands = {bands, $sformatf("%0d", due - used)};
      if (used < due) begin
        old++;
        if (due - used > lag_most) begin
          lag_most = due - used;
        end
      end else if (used > due) begin
        env.check_fail($sformatf("frame %0d slice %0d uses a pose committed after its start", frame,
                                 s));
      end
    end
    summary = {summary, (summary == "") ? "" : " ", bands};
    note($sformatf("frame %0d: slices %s late, buffer %0d", frame, bands, buffer_of_frame));
  endtask

  // ---------------------------------------------------------------------------
  // best-effort quad with many misses behind a slow bucket

  localparam int QW_RATE = 64;
  localparam int QW_DEPTH = 64;
  localparam bit [7:0] QW_SID = 8'h55;
  localparam int QW_JOB_CTX = 5;
  localparam int QW_MISSES = 8;

  // Estimate the lookup passes of every writeback group of one layer: each
  // tap inside the layer names a line, a pass takes at most one line per
  // bank, and the last pass takes one line of every bank that has the most.
  function automatic void rev_wb_passes(input ref_eye_t cfg, input int layer, input int scale,
                                        output int last_most, output int passes_most,
                                        output int lines_total);
    int width = cfg.width >> scale;
    int height = cfg.height >> scale;
    rev_quad_t order[$];
    int start = 0;
    int lines[longint];
    int per_bank[16];
    int passes;
    int last;
    last_most = 0;
    passes_most = 0;
    lines_total = 0;
    rev_wb_order(width, height, 1'b0, order);
    while (start < order.size()) begin
      int stop = start;
      lines.delete();
      passes = 0;
      last = 0;
      while (stop < order.size() && order[stop].group == order[start].group) begin
        stop++;
      end
      for (int b = 0; b < 16; b++) begin
        per_bank[b] = 0;
      end
      for (int n = start; n < stop; n++) begin
        for (int p = 0; p < 4; p++) begin
          int dx = order[n].x + p % 2;
          int dy = order[n].y + p / 2;
          int tx = (2 * dx + 1) << scale;
          int ty = (2 * dy + 1) << scale;
          bit border;
          int u;
          int v;
          int i0;
          int j0;
          int weight[4];
          if (dx >= width || dy >= height) begin
            continue;
          end
          slr_ref_pkg::sample_uv(cfg, layer, tx, ty, 1, border, u, v);
          slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
          for (int t = 0; t < 4; t++) begin
            int i = i0 + t % 2;
            int j = j0 + t / 2;
            if (i >= 0 && i < cfg.layer[layer].width && j >= 0 && j < cfg.layer[layer].height) begin
              lines[(longint'(j >> 1) << 20) | longint'(i >> 3)] = 1;
            end
          end
        end
      end
      foreach (lines[key]) begin
        int line_x = int'(key & 20'hFFFFF);
        int line_y = int'(key >> 20);
        per_bank[((line_x & 3) << 2) | (line_y & 3)]++;
      end
      lines_total += lines.size();
      for (int b = 0; b < 16; b++) begin
        if (per_bank[b] > passes) begin
          passes = per_bank[b];
        end
      end
      for (int b = 0; b < 16; b++) begin
        if (passes > 0 && per_bank[b] == passes) begin
          last++;
        end
      end
      if (passes >= 2 && last > last_most) begin
        last_most = last;
        passes_most = passes;
      end
      start = stop;
    end
  endfunction

  // Eye 1's layer is rotated so that a writeback group at 1/8 scale needs
  // at least two passes whose last takes eight or more lines. Context 5
  // writes it back through a bucket of 64 bytes/us, one line at a time, so
  // such a pass waits about eight microseconds for its reads. Both eyes must
  // stay exact and free of underruns throughout.
  task automatic test_rev_be_quad_wait();
    hmat_t h;
    ref_eye_t cfg;
    real angle = -1.0;
    int last_most;
    int passes_most;
    int lines_total;
    int pitch;
    int fill_start;
    longint unsigned start;
    longint unsigned bound;
    longint unsigned bytes_start;
    logic [31:0] cons;
    bit done = 1'b0;
    watchdog_cycles = 1_500_000;

    // rotation of eye 1's layer with a last pass of eight misses
    panel_setup(REV_PANEL, REV_PANEL);
    cfg = env.active_cfg[1];
    cfg.layer[0].owner_valid = 1'b1;
    cfg.layer[0].enable = 1'b1;
    cfg.layer[0].width = 128;
    cfg.layer[0].height = 128;
    cfg.layer[0].x0 = 0;
    cfg.layer[0].y0 = 0;
    cfg.layer[0].x1 = REV_PANEL;
    cfg.layer[0].y1 = REV_PANEL;
    for (int step = 0; step <= 20 && angle < 0.0; step++) begin
      make_homography(cfg.layer[0].h, 1.5 * step, 1.0, 32.0, 32.0, 64.0, 64.0);
      rev_wb_passes(cfg, 0, EIGHTH, last_most, passes_most, lines_total);
      if (last_most >= QW_MISSES) begin
        angle = 1.5 * step;
      end
    end
    env.checks_done++;
    if (angle < 0.0) begin
      env.check_fail("no rotation gives a writeback group whose last pass takes eight lines");
      return;
    end
    note($sformatf("eye 1 layer at %0.1f degrees: a group of %0d passes takes %0d lines in its last, %0d lines over all groups",
                   angle, passes_most, last_most, lines_total));

    // both eyes from real-time contexts, eye 1 written back by context 5
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 60, 20));
    env.fill_texture(RGBA8, REV_TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, REV_TEX1, 512, 128, 128, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0011_0000), .sid(8'h51), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REV_TEX0), .pitch(384), .w(96),
               .h(96));
    make_homography(h, 5.0, 1.1, 32.0, 32.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(REV_TEX1), .pitch(512), .w(128),
               .h(128), .border(32'h8040_2010));
    make_homography(h, angle, 1.0, 32.0, 32.0, 64.0, 64.0);
    pose_write(.eye(RIGHT), .h(h), .layer(0));
    ctx_open(QW_JOB_CTX, .weight(1), .ways(8'b1100_0000), .rd_bytes_per_us(QW_RATE),
             .sid(QW_SID), .prot(NONSECURE), .best_effort(1'b1), .depth(QW_DEPTH), .out_cap(16));
    env.ring_setup(QW_JOB_CTX, REV_RING + 40'h1_0000 * QW_JOB_CTX, 2);
    env.reg_write(env.caddr(QW_JOB_CTX, C_IRQ_ENABLE), 32'h3);
    run_frames(2);
    rev_expect_now(2'b11);

    // The job reads at most every group's lines once at the bucket rate, so
    // it must complete within that time plus 20 us.
    bound = (longint'(lines_total) * 64 / QW_RATE + 20) * 450;
    pitch = weak_pitch(RIGHT, EIGHTH);
    rev_irq_clear();
    wb_submit(QW_JOB_CTX, RIGHT, EIGHTH, RGBA8, REV_DST, pitch, 16'h51);
    apb_flush();
    start = cycle;
    bytes_start = rev_rd_bytes[QW_SID];
    fill_start = rev_fill_now();
    note($sformatf("job of ctx %0d started, bound %0d cycles", QW_JOB_CTX, bound));
    while (!done && cycle - start < bound + 2_000) begin
      wait_cycles(2_000);
      reg_read(env.caddr(QW_JOB_CTX, C_RING_CONS), cons);
      done = (cons[15:0] == 16'd1);
      void'(rev_check_frames(2'b11));
      note($sformatf("%0d cycles: ctx %0d read %0d bytes, %0d underrun beats", cycle - start,
                     QW_JOB_CTX, rev_rd_bytes[QW_SID] - bytes_start, rev_fill_now() - fill_start));
    end
    run_frames(1);
    void'(rev_check_frames(2'b11));

    env.checks_done++;
    $display("job of ctx %0d: %s %0d cycles after the doorbell (bound %0d), %0d read bytes, %0d underrun beats on the outputs",
             QW_JOB_CTX, done ? "interrupt" : "not done after", done ?
             rev_irq_rise[QW_JOB_CTX] - longint'(start) : longint'(cycle - start), bound,
             rev_rd_bytes[QW_SID] - bytes_start, rev_fill_now() - fill_start);
    if (done && rev_irq_rise[QW_JOB_CTX] - longint'(start) > longint'(bound)) begin
      env.check_fail($sformatf("the job of ctx %0d completed after %0d cycles, beyond %0d",
                               QW_JOB_CTX, rev_irq_rise[QW_JOB_CTX] - longint'(start), bound));
    end
    if (!done) begin
      env.check_fail($sformatf("the job of ctx %0d did not complete within %0d cycles", QW_JOB_CTX,
                               bound));
    end else begin
      void'(env.check_wb_image("ctx 5 image", env.active_cfg[1], EIGHTH, RGBA8, QW_JOB_CTX,
                               REV_DST, pitch, WB_GUARD));
    end
    if (rev_fill_now() != fill_start) begin
      env.check_fail($sformatf("%0d underrun beats while the slow best-effort job ran",
                               rev_fill_now() - fill_start));
    end
    rev_no_fault(0, "display of eye 0");
    rev_no_fault(1, "display of eye 1");
  endtask

  // ---------------------------------------------------------------------------
  // writeback quads in flight at an owner change of a mesh slot

  localparam int WBO_TRIALS = 6;
  localparam int WBO_DELAY[WBO_TRIALS] = '{0, 8, 16, 32, 64, 128};
  localparam bit [7:0] WBO_SID = 8'h56;
  localparam int WBO_CTX = 5;

  // Layer 1 of eye 0 is in mesh mode and changes hands between contexts 1
  // and 2 while context 5 writes eye 0 back, a number of cycles after the
  // vertex responses of one of its tiles. Writeback quads issued before the
  // change complete with the old binding, and the rest without the layer.
  task automatic test_rev_wb_owner_mesh();
    hmat_t h;
    real scale[3] = '{1.0, 1.0, 1.0};
    real dx[3] = '{3.0, 2.0, 1.0};
    real dy[3] = '{-2.0, -1.0, 0.0};
    int pitch;
    int splits = 0;
    watchdog_cycles = 1_500_000;

    panel_setup(REV_PANEL, REV_PANEL);
    pitch = weak_pitch(LEFT, FULL);
    env.bg_color(LEFT, pix_word(60, 30, 90));
    env.fill_texture(RGBA8, REV_TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, REV_TEX1, 384, 80, 80, 1);
    env.fill_texture(RGBA8, REV_TEX2, 384, 80, 80, 3);
    mesh_reference_barrel(REV_MESH1, REV_PANEL, REV_PANEL);
    mesh_barrel(REV_MESH2, REV_PANEL, REV_PANEL, -0.1, scale, dx, dy);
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
    ctx_open(WBO_CTX, .weight(1), .ways(8'b1100_0000), .sid(WBO_SID), .prot(NONSECURE),
             .best_effort(1'b1), .out_cap(32));
    env.ring_setup(WBO_CTX, REV_RING + 40'h1_0000 * WBO_CTX, 3);
    env.reg_write(env.caddr(WBO_CTX, C_IRQ_ENABLE), 32'h3);
    for (int c = 0; c < 3; c++) begin
      env.reg_write(env.caddr(c, C_IRQ_ENABLE), 32'h2);
    end
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    for (int trial = 0; trial < WBO_TRIALS; trial++) begin
      int old_owner = (trial % 2 == 0) ? 1 : 2;
      int new_owner = 3 - old_owner;
      longint unsigned new_tex = (new_owner == 2) ? REV_TEX2 : REV_TEX1;
      longint unsigned new_mesh = (new_owner == 2) ? REV_MESH2 : REV_MESH1;
      longint unsigned dst = REV_DST + 40'h10_0000 * trial;
      int tile_reads = 4 + 2 * trial;
      ref_eye_t old_cfg = env.active_cfg[0];
      ref_eye_t clear_cfg;
      int unsigned old_words[];
      int unsigned clear_words[];
      int unsigned seen[];
      bit prot[];
      rev_quad_t order[$];
      rev_split_t r;
      longint unsigned change;
      int change_frames;
      logic [31:0] cons;
      bit done = 1'b0;
      string what = $sformatf("trial %0d (ctx %0d to ctx %0d, %0d cycles after vertex response %0d)",
                              trial, old_owner, new_owner, WBO_DELAY[trial], tile_reads);

      // expected images of the old binding and of the cleared slot
      clear_cfg = old_cfg;
      clear_cfg.layer[1] = iso_cleared(clear_cfg.layer[1]);
      clear_cfg.layer[1].owner_ctx = new_owner;
      env.render_wb(old_cfg, FULL, RGBA8, WBO_CTX, old_words, prot);
      env.render_wb(clear_cfg, FULL, RGBA8, WBO_CTX, clear_words, prot);

      // start the job and change the owner behind one of its tile reads
      rev_watch(int'(WBO_SID), 40'h81_0000_0000, 40'h81_FFFF_FFFF);
      wb_submit(WBO_CTX, LEFT, FULL, RGBA8, dst, pitch, 16'h60 + trial);
      apb_flush();
      for (int n = 0; n < 100_000 && rev_watch_answered < tile_reads; n++) begin
        @(posedge clk);
      end
      env.checks_done++;
      if (rev_watch_answered < tile_reads) begin
        env.check_fail($sformatf("%s: only %0d vertex reads of the job answered", what,
                                 rev_watch_answered));
        break;
      end
      wait_cycles(WBO_DELAY[trial]);
      env.slot_owner_reg &= ~(32'hF << 4);
      env.slot_owner_reg |= (32'h8 | 32'(new_owner)) << 4;
      apb.write(env.gaddr(G_SLOT_OWNER), env.slot_owner_reg, 4'hF, APB_PRIV_SECURE);
      change = apb.last_done_cycle;
      change_frames = frames_of(0);
      env.shadow_cfg[0].layer[1] = iso_cleared(env.shadow_cfg[0].layer[1]);
      env.active_cfg[0].layer[1] = iso_cleared(env.active_cfg[0].layer[1]);
      env.shadow_cfg[0].layer[1].owner_ctx = new_owner;
      env.active_cfg[0].layer[1].owner_ctx = new_owner;
      note($sformatf("%s: owner changed at cycle %0d, %0d vertex reads of the job answered",
                     what, change, rev_watch_answered));

      // wait for the job, then compare its image quad by quad in issue order
      for (int poll = 0; poll < 100 && !done; poll++) begin
        wait_cycles(1_000);
        reg_read(env.caddr(WBO_CTX, C_RING_CONS), cons);
        done = (cons[15:0] == 16'(trial + 1));
      end
      env.checks_done++;
      if (!done) begin
        logic [31:0] status;
        logic [31:0] code;
        reg_read(env.caddr(WBO_CTX, C_STATUS), status);
        reg_read(env.caddr(WBO_CTX, C_FAULT_CODE), code);
        env.check_fail($sformatf("%s: the job did not complete (C_STATUS 0x%0h, C_FAULT_CODE 0x%0h)",
                                 what, status, code));
        break;
      end
      note($sformatf("%s: job done with %0d vertex reads answered in all", what,
                     rev_watch_answered));
      rev_wb_words(dst, pitch, REV_PANEL, REV_PANEL, seen);
      rev_wb_order(REV_PANEL, REV_PANEL, 1'b1, order);
      r = rev_split(seen, old_words, clear_words, REV_PANEL, order, 1'b0);
      rev_split_check(what, r, 1'b0);
      if (r.first != 0 && r.second != 0) begin
        splits++;
      end
      for (int c = 0; c <= 2; c++) begin
        rev_no_fault(c, what);
      end
      rev_no_fault(WBO_CTX, what);

      // Compare the first display frame whose quads were all issued after
      // the change. The frame in flight at the change and the first rows of
      // the one after it may be issued before it, while a short job ends.
      do begin
        run_frames(1);
      end while (frames_of(0) < change_frames + 3);
      note($sformatf("%s: display frame %0d against the cleared slot", what, frames_of(0) - 1));
      env.render(0, clear_cfg, seen, prot);
      void'(compare_frame(0, frames_of(0) - 1, seen, prot, TOL));

      // the new owner binds its mesh, and the display shows it
      layer_bind(new_owner, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(new_tex), .pitch(384),
                 .w(80), .h(80), .mesh(new_mesh), .warp(MESH), .border(32'h8020_4060));
      run_frames(3);
      check_frame(.eye(LEFT), .tol_lsb(TOL));
    end

    env.checks_done++;
    note($sformatf("%0d of %0d owner changes split a writeback image between the old binding and the cleared slot",
                   splits, WBO_TRIALS));
    if (splits == 0) begin
      env.check_fail("no owner change fell inside a job, so no writeback quad was in flight");
    end
  endtask

  // ---------------------------------------------------------------------------
  // two best-effort contexts with overlapping way masks

  localparam int OVL_CTX[2] = '{4, 5};
  localparam bit [7:0] OVL_SID[2] = '{8'h64, 8'h65};
  localparam bit [7:0] OVL_WAYS[2] = '{8'b0011_0000, 8'b0110_0000};
  localparam int OVL_TEX_W = 272;
  localparam int OVL_TEX_H = 80;
  localparam int OVL_PITCH = 1088;
  localparam int OVL_LAT_MAX = 400;

  // Layer l maps panel point (x, y) to texel (4 x + 4, y + 1), so at 1/8
  // scale each writeback pixel reads one line, all in bank {2, 2}. Three
  // layers give 36 lines of one bank in a group of 12 pixels, more than the
  // two ways of a mask can hold in its 16 sets, so such groups are staged.
  function automatic void rev_stretch(output hmat_t h);
    h[0] = round_fixed(4.0, 24);
    h[1] = 0;
    h[2] = round_fixed(4.0, 16);
    h[3] = 0;
    h[4] = round_fixed(1.0, 24);
    h[5] = round_fixed(1.0, 16);
    h[6] = 0;
    h[7] = 0;
    h[8] = round_fixed(1.0, 24);
  endfunction

  task automatic test_rev_be_overlap();
    hmat_t h;
    longint unsigned tex[3] = '{REV_TEX1, REV_TEX2, REV_TEX3};
    int pitch;
    int last_most;
    int passes_most;
    int lines_total = 0;
    int fill_start;
    longint unsigned start;
    longint unsigned bound;
    longint unsigned finish[2] = '{0, 0};
    logic [31:0] cons;
    int hblank = 700;
    watchdog_cycles = 1_500_000;

    // three layers of one real-time context over the top 32 lines
    panel_setup(REV_PANEL, REV_PANEL);
    pitch = weak_pitch(LEFT, EIGHTH);
    env.bg_color(LEFT, pix_word(20, 60, 100));
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    rev_stretch(h);
    for (int l = 0; l < 3; l++) begin
      env.fill_texture(RGBA8, tex[l], OVL_PITCH, OVL_TEX_W, OVL_TEX_H, (l == 0) ? 0 : 1);
      layer_bind(0, .eye(LEFT), .layer(l), .fmt(RGBA8), .base(tex[l]), .pitch(OVL_PITCH),
                 .w(OVL_TEX_W), .h(OVL_TEX_H), .border(32'hFF40_2010));
      pose_write(.eye(LEFT), .h(h), .layer(l), .x0(0), .y0(0), .x1(REV_PANEL), .y1(32));
    end
    for (int l = 0; l < 3; l++) begin
      int lines;
      rev_wb_passes(env.shadow_cfg[0], l, EIGHTH, last_most, passes_most, lines);
      lines_total += lines;
    end
    note($sformatf("the three layers take %0d lines over the groups of a job at 1/8 scale",
                   lines_total));

    // two best-effort contexts whose two-way masks share way 5
    for (int k = 0; k < 2; k++) begin
      ctx_open(OVL_CTX[k], .weight(1), .ways(OVL_WAYS[k]), .sid(OVL_SID[k]), .prot(NONSECURE),
               .best_effort(1'b1), .out_cap(32), .mshr_cap(32));
      env.ring_setup(OVL_CTX[k], REV_RING + 40'h1_0000 * OVL_CTX[k], 2);
      env.reg_write(env.caddr(OVL_CTX[k], C_IRQ_ENABLE), 32'h3);
    end

    // The display reads 33 lines a layer per texel row, so lines are long
    // enough that it needs well under half of the MSHRs.
    void'($value$plusargs("OVL_HBLANK=%d", hblank));
    sink_timing(173, hblank, 3000);
    run_frames(2);
    rev_expect_now(2'b01);

    // Every line of both jobs filled one after the other at the longest
    // memory latency, with 100 cycles of queueing each, bounds the jobs.
    bound = 2 * longint'(lines_total) * (OVL_LAT_MAX + 100);
    rev_irq_clear();
    for (int k = 0; k < 2; k++) begin
      wb_submit(OVL_CTX[k], LEFT, EIGHTH, RGBA8, REV_DST + 40'h10_0000 * k, pitch, 16'h70 + k);
    end
    apb_flush();
    start = cycle;
    fill_start = rev_fill_now();
    note($sformatf("jobs of ctx %0d and %0d started, bound %0d cycles", OVL_CTX[0], OVL_CTX[1],
                   bound));
    while ((finish[0] == 0 || finish[1] == 0) && cycle - start < bound) begin
      wait_cycles(1_000);
      for (int k = 0; k < 2; k++) begin
        if (finish[k] == 0) begin
          reg_read(env.caddr(OVL_CTX[k], C_RING_CONS), cons);
          if (cons[15:0] == 16'd1) begin
            finish[k] = rev_irq_rise[OVL_CTX[k]] - longint'(start);
            note($sformatf("job of ctx %0d done after %0d cycles", OVL_CTX[k], finish[k]));
          end
        end
      end
      void'(rev_check_frames(2'b01));
    end
    run_frames(1);
    void'(rev_check_frames(2'b01));

    $display("jobs of ctx %0d and %0d: %0d and %0d cycles (0 not done, bound %0d), %0d underrun beats",
             OVL_CTX[0], OVL_CTX[1], finish[0], finish[1], bound, rev_fill_now() - fill_start);
    for (int k = 0; k < 2; k++) begin
      env.checks_done++;
      if (finish[k] == 0) begin
        logic [31:0] status;
        reg_read(env.caddr(OVL_CTX[k], C_STATUS), status);
        env.check_fail($sformatf("the job of ctx %0d did not complete within %0d cycles (C_STATUS 0x%0h, RING_CONS read 0)",
                                 OVL_CTX[k], bound, status));
      end else begin
        void'(env.check_wb_image($sformatf("ctx %0d image", OVL_CTX[k]), env.active_cfg[0], EIGHTH,
                                 RGBA8, OVL_CTX[k], REV_DST + 40'h10_0000 * k, pitch, WB_GUARD));
      end
      rev_no_fault(OVL_CTX[k], "overlapping masks");
    end
    env.checks_done++;
    if (rev_fill_now() != fill_start) begin
      env.check_fail($sformatf("%0d underrun beats while the jobs ran", rev_fill_now() - fill_start));
    end
  endtask

  // ---------------------------------------------------------------------------
  // owner halted between a writeback job's reads and its pixels

  localparam int HALT_TRIALS = 6;
  localparam int HALT_DELAY[HALT_TRIALS] = '{0, 16, 48, 96, 192, 384};
  localparam int HALT_READS = 24;
  localparam int HALT_RING_LATENCY = 20;
  localparam bit [7:0] HALT_SID = 8'h47;
  localparam int HALT_CTX = 5;
  localparam int unsigned HALT_FILL = 32'hFF30_80C0;

  task automatic rev_halt_setup();
    hmat_t h;
    panel_setup(REV_PANEL, REV_PANEL);
    env.bg_color(LEFT, pix_word(30, 70, 110));
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h40), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h41), .prot(NONSECURE), .fill(HALT_FILL));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REV_TEX0), .pitch(384), .w(96),
               .h(96));
    make_homography(h, 4.0, 1.1, 32.0, 32.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(REV_TEX1), .pitch(256), .w(48),
               .h(48), .border(32'h8040_2010));
    make_homography(h, -7.0, 0.8, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(6), .y0(4), .x1(58), .y1(60));
    env.ring_setup(1, REV_RING + 40'h1_0000, 2);
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h2);
    env.reg_write(env.caddr(0, C_IRQ_ENABLE), 32'h2);
    ctx_open(HALT_CTX, .weight(1), .ways(8'b1111_0000), .sid(HALT_SID), .prot(NONSECURE),
             .best_effort(1'b1), .out_cap(32));
    env.ring_setup(HALT_CTX, REV_RING + 40'h1_0000 * HALT_CTX, 2);
    env.reg_write(env.caddr(HALT_CTX, C_IRQ_ENABLE), 32'h3);
  endtask

  // Context 1 owns layer 1 of eye 0 and halts on a descriptor error while
  // context 5 writes eye 0 back, a number of cycles after the job's 24th
  // read of layer 1's texture. Writeback groups issued before the halt keep
  // the texture and the rest show context 1's fill colour.
  task automatic test_rev_halt_after_read();
    int pitch = 0;
    int splits = 0;
    watchdog_cycles = 1_500_000;
    env.fill_texture(RGBA8, REV_TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, REV_TEX1, 256, 48, 48, 0);
    mem.add_read_latency(REV_RING + 40'h1_0000, REV_RING + 40'h1_FFFF, HALT_RING_LATENCY,
                         HALT_RING_LATENCY);

    for (int trial = 0; trial < HALT_TRIALS; trial++) begin
      ref_eye_t run_cfg;
      ref_eye_t halt_cfg;
      int unsigned run_words[];
      int unsigned halt_words[];
      int unsigned seen[];
      bit prot[];
      rev_quad_t order[$];
      rev_split_t r;
      longint unsigned trigger;
      longint unsigned doorbell;
      longint unsigned dst = REV_DST + 40'h10_0000 * trial;
      bit done;
      string what = $sformatf("trial %0d (halt %0d cycles after read %0d of layer 1)", trial,
                              HALT_DELAY[trial], HALT_READS);

      block_reset(4, 1'b1);
      for (int c = 0; c < 8; c++) begin
        wb_job_range[c] = -1;
      end
      rev_halt_setup();
      pitch = weak_pitch(LEFT, FULL);
      run_frames(1);
      check_frame(.eye(LEFT), .tol_lsb(TOL));

      run_cfg = env.active_cfg[0];
      halt_cfg = run_cfg;
      halt_cfg.ctx_halted[1] = 1'b1;
      env.render_wb(run_cfg, FULL, RGBA8, HALT_CTX, run_words, prot);
      env.render_wb(halt_cfg, FULL, RGBA8, HALT_CTX, halt_words, prot);

      // start the job and halt ctx 1 behind its reads of layer 1
      rev_irq_clear();
      rev_watch(int'(HALT_SID), REV_TEX1, REV_TEX1 + 256 * 49 - 1);
      wb_submit(HALT_CTX, LEFT, FULL, RGBA8, dst, pitch, 16'h40 + trial);
      apb_flush();
      for (int n = 0; n < 100_000 && rev_watch_issued < HALT_READS; n++) begin
        @(posedge clk);
      end
      trigger = cycle;
      env.checks_done++;
      if (rev_watch_issued < HALT_READS) begin
        env.check_fail($sformatf("%s: the job made only %0d reads of layer 1", what,
                                 rev_watch_issued));
        break;
      end
      wait_cycles(HALT_DELAY[trial]);
      job_submit(1, .kind(0), .dst(REV_DST + 40'h100_0000 + 40'h10_0000 * trial), .eye(LEFT),
                 .doorbell(1'b0));
      apb.write(env.caddr(1, C_RING_PROD), 32'h1, 4'hF, APB_PRIV_SECURE);
      doorbell = apb.last_done_cycle;

      wb_wait(HALT_CTX, 1, 200, done);
      env.checks_done++;
      note($sformatf("%s: read %0d at cycle %0d, doorbell done %0d cycles later, ctx 1 halt interrupt %0d cycles after the read",
                     what, HALT_READS, trigger, doorbell - trigger,
                     rev_irq_rise[1] < 0 ? -1 : rev_irq_rise[1] - longint'(trigger)));
      if (!done) begin
        env.check_fail($sformatf("%s: the job of ctx %0d did not complete", what, HALT_CTX));
        continue;
      end
      if (rev_irq_rise[1] < 0) begin
        env.check_fail($sformatf("%s: ctx 1 raised no fault interrupt", what));
      end

      // the image splits once from the texture to the fill colour
      rev_wb_words(dst, pitch, REV_PANEL, REV_PANEL, seen);
      rev_wb_order(REV_PANEL, REV_PANEL, 1'b0, order);
      r = rev_split(seen, run_words, halt_words, REV_PANEL, order, 1'b0);
      rev_split_check(what, r, 1'b0);
      if (r.first != 0 && r.second != 0) begin
        splits++;
      end

      // fault records and the display with ctx 1 halted
      iso_expect(env.caddr(1, C_FAULT_CODE), 32'(FAULT_DESC), 32'hF, "ctx 1 C_FAULT_CODE");
      iso_expect(env.caddr(1, C_STATUS), 32'h3, 32'h3, "ctx 1 C_STATUS");
      rev_no_fault(0, what);
      rev_no_fault(HALT_CTX, what);
      env.active_cfg[0].ctx_halted[1] = 1'b1;
      env.shadow_cfg[0].ctx_halted[1] = 1'b1;
      run_frames(2);
      check_frame(.eye(LEFT), .tol_lsb(TOL));
    end

    env.checks_done++;
    note($sformatf("%0d of %0d halts split a writeback image between the texture and the fill colour",
                   splits, HALT_TRIALS));
    if (splits == 0) begin
      env.check_fail("no halt fell inside the job, so no writeback quad of layer 1 was in flight");
    end
  endtask

  // ---------------------------------------------------------------------------
  // owner change at a sweep of cycles around a slot's pass

  localparam int OWN_WIDTH = 64;
  localparam int OWN_HEIGHT = 32;
  localparam int OWN_TARGET_X = 32;
  localparam int OWN_TARGET_Y = 16;
  localparam int OWN_SWEEP = 4;

  int unsigned own_old_pix[];
  int unsigned own_clear_pix[];

  task automatic rev_owner_setup();
    hmat_t h;
    panel_setup(OWN_WIDTH, OWN_HEIGHT);
    env.bg_color(LEFT, pix_word(80, 40, 10));
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h40), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h41), .prot(NONSECURE));
    ctx_open(2, .ways(8'b0011_0000), .sid(8'h42), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(REV_TEX0), .pitch(384), .w(96),
               .h(96));
    make_homography(h, 4.0, 1.1, 32.0, 16.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(REV_TEX1), .pitch(256), .w(48),
               .h(48), .border(32'h8040_2010));
    make_homography(h, -7.0, 0.8, 32.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(4), .y0(4), .x1(60), .y1(30));
    for (int c = 0; c < 3; c++) begin
      env.reg_write(env.caddr(c, C_IRQ_ENABLE), 32'h2);
    end
    iso_small_timing();
  endtask

  // Start from reset, let frame 0 out, and move slot 1 from context 1 to
  // context 2 so that the write completes a given number of cycles after
  // frame 0 ends. Frame 1 must show the old binding up to one group and the
  // cleared slot after it. Returns the issue position of the first cleared
  // quad.
  task automatic rev_owner_trial(input int delay, output int split, output longint unsigned done);
    longint unsigned start;
    rev_quad_t order[$];
    rev_split_t r;
    int unsigned seen[];
    int frame;
    string what;

    block_reset(4, 1'b1);
    rev_owner_setup();
    engine_start(2'b01);
    frame = frames_of(0) + 1;
    apb_flush();
    while (frames_of(0) < frame) begin
      @(posedge clk);
    end
    start = apb.cycle;
    while (apb.cycle + 2 < start + delay) begin
      @(posedge clk);
    end
    env.slot_owner_reg &= ~(32'hF << 4);
    env.slot_owner_reg |= 32'hA << 4;
    apb.write(env.gaddr(G_SLOT_OWNER), env.slot_owner_reg, 4'hF, APB_PRIV_SECURE);
    done = apb.last_done_cycle - start;
    while (frames_of(0) <= frame) begin
      @(posedge clk);
    end

    what = $sformatf("owner change done %0d cycles after frame 0", done);
    if (!sink0.get_frame(frame, seen)) begin
      env.check_fail($sformatf("%s: frame %0d is not held by the sink", what, frame));
      split = -1;
      return;
    end
    rev_display_order(OWN_WIDTH, OWN_HEIGHT, order);
    r = rev_split(seen, own_old_pix, own_clear_pix, OWN_WIDTH, order, 1'b1);
    rev_split_check(what, r, 1'b0);
    split = r.split;

    // no fault and no interrupt of any context, and the old owner's reads
    // carry its own stream (checked by the read scoreboard)
    for (int c = 0; c < 3; c++) begin
      rev_no_fault(c, what);
    end
    apb_flush();
    @(negedge clk);
    env.checks_done++;
    if (ctx_irq !== '0) begin
      env.check_fail($sformatf("%s: o_ctx_irq %08b after the owner change", what, ctx_irq));
    end
  endtask

  task automatic test_rev_owner_change_cycle();
    ref_eye_t cfg;
    bit prot[];
    int target;
    int lo;
    int hi;
    int split_lo;
    int split_hi;
    int split;
    int last_split = -1;
    int positions[int];
    longint unsigned done;
    int trials = 0;
    watchdog_cycles = 1_500_000;

    // expected frames of the old binding and of the cleared slot
    env.fill_texture(RGBA8, REV_TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, REV_TEX1, 256, 48, 48, 0);
    rev_owner_setup();
    cfg = env.active_cfg[0];
    env.render(0, cfg, own_old_pix, prot);
    cfg.layer[1] = iso_cleared(cfg.layer[1]);
    cfg.layer[1].owner_ctx = 2;
    env.render(0, cfg, own_clear_pix, prot);
    target = (OWN_TARGET_Y / 2) * (OWN_WIDTH / 2) + OWN_TARGET_X / 2;

    // bisect to the last change that still leaves the target quad old
    lo = 20;
    hi = 8_000;
    rev_owner_trial(lo, split_lo, done);
    rev_owner_trial(hi, split_hi, done);
    trials += 2;
    note($sformatf("first cleared quad at issue position %0d for delay %0d and %0d for %0d (target %0d)",
                   split_lo, lo, split_hi, hi, target));
    if (split_lo < 0 || split_hi < 0 || split_lo > target || split_hi <= target) begin
      env.check_fail("the delays do not bracket the target quad's slot");
      return;
    end
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      rev_owner_trial(mid, split, done);
      trials++;
      if (split < 0) begin
        return;
      end
      if (split <= target) begin
        lo = mid;
      end else begin
        hi = mid;
      end
    end
    note($sformatf("after %0d trials: the target quad's group is cleared for delay %0d and old for %0d",
                   trials, lo, hi));

    // every cycle around that pass
    for (int delay = lo - OWN_SWEEP; delay <= hi + OWN_SWEEP; delay++) begin
      rev_owner_trial(delay, split, done);
      trials++;
      positions[split] = 1;
      note($sformatf("delay %0d: write done at %0d, first cleared quad at issue position %0d",
                     delay, done, split));
      env.checks_done++;
      if (split < last_split) begin
        env.check_fail($sformatf("a later owner change at delay %0d cleared quad %0d, an earlier one %0d",
                                 delay, split, last_split));
      end
      last_split = split;
    end
    note($sformatf("%0d trials, %0d split positions in the sweep", trials, positions.size()));
    env.checks_done++;
    if (positions.size() < 2) begin
      env.check_fail("the sweep never moved the split, so no change fell at a slot's pass");
    end
  endtask

  // ---------------------------------------------------------------------------

  task automatic run_review_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_rev_bind_pose": test_rev_bind_pose();
      "top_rev_be_quad_wait": test_rev_be_quad_wait();
      "top_rev_wb_owner_mesh": test_rev_wb_owner_mesh();
      "top_rev_be_overlap": test_rev_be_overlap();
      "top_rev_halt_after_read": test_rev_halt_after_read();
      "top_rev_owner_change_cycle": test_rev_owner_change_cycle();
      default: found = 1'b0;
    endcase
  endtask
