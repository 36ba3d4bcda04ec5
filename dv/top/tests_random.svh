// Constrained-random frames

  localparam int RANDOM_SLICE_LINES = 16;
  localparam int RANDOM_LEAD_LINES = 6;
  localparam int RANDOM_WB_CTX = 4;
  localparam int RANDOM_WB_POLLS = 2000;
  localparam bit [7:0] RANDOM_WAYS[8] = '{8'h03, 8'h0C, 8'h30, 8'hC0, 8'h0F, 8'hF0, 8'h3C, 8'hFF};
  localparam int RANDOM_BT601[9] = '{1192, 0, 1634, 1192, -401, -833, 1192, 2066, 0};
  localparam int RANDOM_BT709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};

  int unsigned random_state = 1;
  int          random_seed = 1;
  int          random_episode = 0;
  int          random_width = 0;
  int          random_height = 0;
  bit [1:0]    random_eyes = 2'b00;
  int          random_tex_w[2][4];
  int          random_tex_h[2][4];
  int          random_layers[2];
  int          random_protect_pct = 0;

  // expected composition of pose set A and B of each eye, before sharpen
  ref_eye_t    random_cfg_a[2];
  ref_eye_t    random_cfg_b[2];
  int          random_wide_a[2][];
  int          random_wide_b[2][];
  bit          random_prot_a[2][];
  bit          random_prot_b[2][];
  int unsigned random_pix_a[2][];
  int unsigned random_pix_b[2][];
  bit          random_have_b = 1'b0;

  // frame bookkeeping of the running episode
  int          random_next_frame[2];
  int          random_switch_frame[2];
  bit [1:0]    random_commit_mask = 2'b00;
  int          random_sent_at_clear[2];
  string       random_fill_list[2];
  int          random_frames_checked = 0;
  int          random_frames_failed = 0;
  int          random_fill_beats = 0;
  int          random_fill_frames = 0;
  int          random_undefined_lines = 0;

  // ---------------------------------------------------------------------------
  // draws

  // Draw from a private xorshift generator, so a seed replays the same run.
  function automatic int unsigned random_next();
    int unsigned x = random_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    random_state = (x == 0) ? 32'h9E37_79B9 : x;
    return random_state;
  endfunction

  function automatic int random_range(input int lo, input int hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + int'(random_next() % 32'(hi - lo + 1));
  endfunction

  function automatic bit random_chance(input int percent);
    return int'(random_next() % 100) < percent;
  endfunction

  function automatic real random_real(input real lo, input real hi);
    return lo + (hi - lo) * real'(random_next() % 1_000_001) / 1_000_000.0;
  endfunction

  function automatic int unsigned random_color();
    return pix_word(random_range(0, 1023), random_range(0, 1023), random_range(0, 1023));
  endfunction

  // one megabyte per surface, plane and mesh
  function automatic longint unsigned random_surface(input int index);
    return 40'h84_0000_0000 + longint'(index) * 40'h10_0000;
  endfunction

  function automatic int random_pitch(input tex_fmt_e fmt, input int texels);
    int bytes = (fmt == YUV420) ? 4 * ((texels + 1) / 2) : 4 * texels;
    return ((bytes + 63) / 64) * 64;
  endfunction

  // Fill an RGB surface with noise, opaque or premultiplied by a random alpha.
  function automatic void random_fill_rgb(input tex_fmt_e fmt, input longint unsigned base,
                                          input int pitch, input int width, input int height,
                                          input bit opaque);
    int alpha_max = (fmt == RGBA8) ? 255 : 3;
    for (int j = 0; j < height; j++) begin
      for (int i = 0; i < width; i++) begin
        int alpha = opaque ? alpha_max : random_range(0, alpha_max);
        int limit = (fmt == RGBA8) ? alpha : alpha * 341;
        int unsigned word;
        if (fmt == RGBA8) begin
          word = (32'(alpha) << 24) | (32'(random_range(0, limit)) << 16) |
              (32'(random_range(0, limit)) << 8) | 32'(random_range(0, limit));
        end else begin
          word = (32'(alpha) << 30) | (32'(random_range(0, limit)) << 20) |
              (32'(random_range(0, limit)) << 10) | 32'(random_range(0, limit));
        end
        slr_tb_mem_pkg::write32(base + longint'(j) * pitch + 4 * i, word);
      end
    end
  endfunction

  // Fill both planes of a YUV surface with noise.
  function automatic void random_fill_yuv(input longint unsigned luma,
                                          input longint unsigned chroma, input int pitch,
                                          input int width, input int height);
    for (int j = 0; j < height; j++) begin
      for (int i = 0; i < width; i++) begin
        slr_tb_mem_pkg::write16(luma + longint'(j) * pitch + 2 * i,
                                16'(random_range(0, 1023) << 6));
      end
    end
    for (int j = 0; j < (height + 1) / 2; j++) begin
      for (int i = 0; i < (width + 1) / 2; i++) begin
        slr_tb_mem_pkg::write32(chroma + longint'(j) * pitch + 4 * i,
                                (32'(random_range(0, 1023)) << 22) |
                                (32'(random_range(0, 1023)) << 6));
      end
    end
  endfunction

  // Draw a destination rectangle: the panel, inside it, past its right or
  // bottom edge, wholly off it, or empty.
  function automatic void random_rect(output int rect[4], output string kind);
    int w = random_width;
    int h = random_height;
    int pick = random_range(0, 99);
    if (pick < 30) begin
      rect = '{0, 0, w, h};
      kind = "panel";
    end else if (pick < 55) begin
      rect[0] = random_range(0, w - 2);
      rect[2] = random_range(rect[0] + 1, w);
      rect[1] = random_range(0, h - 2);
      rect[3] = random_range(rect[1] + 1, h);
      kind = "inside";
    end else if (pick < 85) begin
      rect[0] = random_range(0, w - 1);
      rect[1] = random_range(0, h - 1);
      rect[2] = random_chance(70) ? random_range(w + 1, random_chance(30) ? 4095 : w + 64) :
          random_range(rect[0] + 1, w);
      rect[3] = random_chance(60) ? random_range(h + 1, random_chance(30) ? 4095 : h + 64) :
          random_range(rect[1] + 1, h);
      kind = "partly off";
    end else if (pick < 95) begin
      if (random_chance(50)) begin
        rect[0] = random_range(w, 4000);
        rect[1] = random_range(0, h - 1);
      end else begin
        rect[0] = random_range(0, w - 1);
        rect[1] = random_range(h, 4000);
      end
      rect[2] = random_range(rect[0] + 1, 4095);
      rect[3] = random_range(rect[1] + 1, 4095);
      kind = "off";
    end else begin
      rect[0] = random_range(1, w - 1);
      rect[1] = random_range(0, h - 1);
      rect[2] = random_range(0, rect[0]);
      rect[3] = random_range(rect[1] + 1, h);
      kind = "empty";
    end
  endfunction

  // Draw and write the shadow pose and rectangle of one layer: a rotation of
  // up to 10 degrees, 1/2 to 2 texels per pixel, sometimes a perspective row.
  function automatic string random_pose(input eye_e eye, input int layer);
    hmat_t h;
    int rect[4];
    string kind;
    real angle = random_real(-10.0, 10.0);
    real scale = 2.0 ** random_real(-1.0, 1.0);
    real gx = 0.0;
    real gy = 0.0;
    real pcx;
    real pcy;
    real tcx;
    real tcy;
    int tex_w = random_tex_w[eye][layer];
    int tex_h = random_tex_h[eye][layer];

    random_rect(rect, kind);
    pcx = (rect[0] + ((rect[2] > random_width) ? random_width : rect[2])) / 2.0;
    pcy = (rect[1] + ((rect[3] > random_height) ? random_height : rect[3])) / 2.0;
    if (pcx >= random_width || pcy >= random_height) begin
      pcx = random_width / 2.0;
      pcy = random_height / 2.0;
    end
    pcx += random_real(-8.0, 8.0);
    pcy += random_real(-8.0, 8.0);
    tcx = tex_w / 2.0 + random_real(-tex_w / 4.0, tex_w / 4.0);
    tcy = tex_h / 2.0 + random_real(-tex_h / 4.0, tex_h / 4.0);
    if (random_chance(30)) begin
      gx = random_real(-0.3, 0.3) / random_width;
      gy = random_real(-0.3, 0.3) / random_height;
    end
    make_homography(h, angle, scale, pcx, pcy, tcx, tcy, gx, gy);
    pose_write(.eye(eye), .h(h), .layer(layer), .x0(rect[0]), .y0(rect[1]), .x1(rect[2]),
               .y1(rect[3]), .commit(1'b0));
    return $sformatf("%0.2f deg, scale %0.3f, g %0.5f %0.5f, rect %s [%0d,%0d)x[%0d,%0d)", angle,
                     scale, gx, gy, kind, rect[0], rect[2], rect[1], rect[3]);
  endfunction

  // Draw, fill and bind one layer of an eye.
  function automatic void random_layer(input eye_e eye, input int layer, input int contexts);
    tex_fmt_e fmt = tex_fmt_e'(random_range(0, 2));
    int ctx = random_range(0, contexts - 1);
    int tex_w = random_range(16, random_width + random_width / 2);
    int tex_h = random_range(16, random_height + random_height / 2);
    int pitch = random_pitch(fmt, tex_w);
    bit mesh = random_chance(25);
    bit enable = random_chance(90);
    longint unsigned base = random_surface(8 * eye + 2 * layer);
    longint unsigned chroma = random_surface(8 * eye + 2 * layer + 1);
    int unsigned border = random_next();
    bit protect = 1'b0;
    string pose;

    // only a secure owner may set PROTECT
    if (random_protect_pct != 0 && env.ctx_prot[ctx][1] == 1'b0) begin
      protect = random_chance(random_protect_pct);
    end
    random_tex_w[eye][layer] = tex_w;
    random_tex_h[eye][layer] = tex_h;
    if (mesh) begin
      random_mesh(random_surface(16 + 4 * eye + layer));
    end
    if (fmt == YUV420) begin
      random_fill_yuv(base, chroma, pitch, tex_w, tex_h);
    end else begin
      random_fill_rgb(fmt, base, pitch, tex_w, tex_h, layer == 0 || random_chance(30));
    end
    layer_bind(ctx, .eye(eye), .layer(layer), .fmt(fmt), .base(base), .pitch(pitch), .w(tex_w),
               .h(tex_h), .mesh(mesh ? random_surface(16 + 4 * eye + layer) : 0),
               .warp(mesh ? MESH : HOMOGRAPHY), .chroma(fmt == YUV420 ? chroma : 0),
               .border(border), .protect(protect), .enable(enable), .commit(1'b0));
    pose = random_pose(eye, layer);
    note($sformatf("eye %0d layer %0d: ctx %0d, %s %0dx%0d, %s%s%s, border 0x%08h, %s", eye,
                   layer, ctx, fmt.name(), tex_w, tex_h, mesh ? "mesh" : "homography",
                   enable ? "" : ", disabled", protect ? ", protected" : "", border, pose));
  endfunction

  // Draw the sharpen stage of an eye.
  function automatic void random_sharpen(input eye_e eye);
    int kernel[9];
    int shift;
    int pick = random_range(0, 4);
    bit enable = random_chance(50);
    string text = "";
    case (pick)
      0: begin
        kernel = '{0, -1, 0, -1, 20, -1, 0, -1, 0};
        shift = 4;
      end
      1: begin
        kernel = '{-8, -8, -8, -8, 72, -8, -8, -8, -8};
        shift = 3;
      end
      2: begin
        kernel = '{-128, 127, -128, 127, 127, 127, -128, 127, -128};
        shift = random_range(0, 15);
      end
      default: begin
        foreach (kernel[i]) begin
          kernel[i] = random_range(-16, 16);
        end
        kernel[4] = random_range(0, 64);
        shift = random_range(0, 6);
      end
    endcase
    env.sharpen(eye, kernel, shift, enable);
    foreach (kernel[i]) begin
      text = {text, $sformatf(" %0d", kernel[i])};
    end
    note($sformatf("eye %0d sharpen %s, kernel%s, shift %0d", eye, enable ? "on" : "off", text,
                   shift));
  endfunction

  // Write a barrel mesh of random strength and lateral colour. Each layer
  // has its own, because the read checks give a range one owner.
  function automatic void random_mesh(input longint unsigned base);
    real spread = random_real(0.0, 0.03);
    real scale[3];
    real zero[3] = '{0.0, 0.0, 0.0};
    scale[0] = 1.0 + spread;
    scale[1] = 1.0;
    scale[2] = 1.0 - spread;
    mesh_barrel(base, random_width, random_height, random_real(0.0, 0.15),
                scale, zero, zero);
  endfunction

  // ---------------------------------------------------------------------------
  // expected frames

  // Composite a frame with four fraction bits, before sharpen.
  function automatic void random_compose(input ref_eye_t cfg, output int wide[],
                                         output bit prot[]);
    wide = new[3 * cfg.width * cfg.height];
    prot = new[cfg.width * cfg.height];
    for (int y = 0; y < cfg.height; y++) begin
      for (int x = 0; x < cfg.width; x++) begin
        int p = y * cfg.width + x;
        int d[3];
        slr_ref_pkg::compose_pixel_wide(cfg, x, y, 2 * x + 1, 2 * y + 1, 1'b0, d, prot[p]);
        for (int c = 0; c < 3; c++) begin
          wide[3*p+c] = d[c];
        end
      end
    end
  endfunction

  // Take the composition of A above line "first" and of B from it, show the
  // layers of the slots that the cache released in this frame in their
  // owners' fill colours, then sharpen with the settings of cfg.
  function automatic void random_merge(input int eye, input int frame, input ref_eye_t cfg,
                                       input int first, output int unsigned pix[]);
    int wide[];
    bit prot[];
    bit prot_out[];
    byte unsigned mask[];
    int width = random_cfg_b[eye].width;
    int height = random_cfg_b[eye].height;
    int from = first < 0 ? 0 : first;
    wide = random_wide_a[eye];
    prot = random_prot_a[eye];
    for (int p = from * width; p < width * height; p++) begin
      prot[p] = random_prot_b[eye][p];
      for (int c = 0; c < 3; c++) begin
        wide[3*p+c] = random_wide_b[eye][3*p+c];
      end
    end
    if (env.release_mask(eye, frame, width, height, mask) != 0) begin
      for (int p = 0; p < width * height; p++) begin
        int d[3];
        bit protected_pixel;
        if (mask[p] == 0) begin
          continue;
        end
        env.compose_released(p / width >= from ? random_cfg_b[eye] : random_cfg_a[eye],
                             p % width, p / width, mask[p][3:0], d, protected_pixel);
        prot[p] = protected_pixel;
        for (int c = 0; c < 3; c++) begin
          wide[3*p+c] = d[c];
        end
      end
    end
    slr_ref_pkg::sharpen_frame(cfg, wide, prot, pix, prot_out);
  endfunction

  // Compare a frame with the model. A beat of two underrun-colour pixels is
  // fill and is skipped. With sharpen on, the lines on either side of a row
  // pair sent wholly as fill are skipped too, because the scheduler may have
  // skipped that row pair, and the sharpen then treats them as edges.
  function automatic int random_compare(input int eye, input int frame, input int unsigned seen[],
                                        input int unsigned expected[], input bit sharp_en,
                                        input bit quiet, output int fill_beats,
                                        output int undefined_lines);
    int width = random_width;
    int height = random_height;
    int unsigned fill = env.underrun_color;
    int mismatches = 0;
    bit row_fill[];
    bit undefined[];

    fill_beats = 0;
    undefined_lines = 0;
    if (seen.size() != width * height || expected.size() != width * height) begin
      if (!quiet) begin
        env.check_fail($sformatf("seed %0d episode %0d eye %0d frame %0d holds %0d pixels, expected %0d",
                                 random_seed, random_episode, eye, frame, seen.size(),
                                 width * height));
      end
      return width * height;
    end

    // find lines sent wholly as fill
    row_fill = new[height];
    undefined = new[height];
    for (int y = 0; y < height; y++) begin
      row_fill[y] = 1'b1;
      for (int x = 0; x < width; x++) begin
        if (seen[y*width+x] != fill) begin
          row_fill[y] = 1'b0;
          break;
        end
      end
    end
    if (sharp_en) begin
      for (int y = 0; y + 2 < height; y += 2) begin
        if (row_fill[y] && row_fill[y+1]) begin
          undefined_lines += int'(!undefined[y+2]);
          undefined[y+2] = 1'b1;
          if (y > 0) begin
            undefined_lines += int'(!undefined[y-1]);
            undefined[y-1] = 1'b1;
          end
        end
      end
    end

    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x += 2) begin
        int i = y * width + x;
        if (seen[i] == fill && seen[i+1] == fill && !(expected[i] == fill && expected[i+1] == fill))
            begin
          fill_beats++;
          continue;
        end
        if (undefined[y]) begin
          continue;
        end
        for (int k = 0; k < 2; k++) begin
          if (seen[i+k] != expected[i+k]) begin
            mismatches++;
            if (!quiet && mismatches <= 5) begin
              $display("MISMATCH seed %0d episode %0d frame %0d eye %0d pixel (%0d,%0d): expected 0x%08h (r%0d g%0d b%0d) seen 0x%08h (r%0d g%0d b%0d)",
                       random_seed, random_episode, frame, eye, x + k, y, expected[i+k],
                       chan(expected[i+k], 0), chan(expected[i+k], 1), chan(expected[i+k], 2),
                       seen[i+k], chan(seen[i+k], 0), chan(seen[i+k], 1), chan(seen[i+k], 2));
            end
          end
        end
      end
    end
    return mismatches;
  endfunction

  function automatic bit random_get(input int eye, input int frame, output int unsigned seen[]);
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got) begin
      env.check_fail($sformatf("seed %0d episode %0d eye %0d frame %0d is no longer held by the sink",
                               random_seed, random_episode, eye, frame));
    end
    return got;
  endfunction

  // Record the result of one compared frame.
  function automatic void random_account(input int eye, input int frame, input int mismatches,
                                         input int fill_beats, input int undefined_lines,
                                         input string what);
    random_frames_checked++;
    env.checks_done++;
    random_fill_beats += fill_beats;
    random_undefined_lines += undefined_lines;
    if (fill_beats != 0) begin
      random_fill_frames++;
    end
    random_fill_list[eye] = {random_fill_list[eye], $sformatf(" %0d", fill_beats)};
    if (mismatches != 0) begin
      random_frames_failed++;
      env.check_fail($sformatf("seed %0d episode %0d eye %0d frame %0d (%s): %0d pixels differ from the model, %0d underrun beats",
                               random_seed, random_episode, eye, frame, what, mismatches,
                               fill_beats));
    end else begin
      note($sformatf("seed %0d episode %0d eye %0d frame %0d (%s) equals the model, %0d underrun beats, %0d lines undefined",
                     random_seed, random_episode, eye, frame, what, fill_beats,
                     undefined_lines));
    end
  endfunction

  function automatic void random_check_one(input int eye, input int frame, input bit pose_b);
    int unsigned seen[];
    int fill_beats;
    int undefined_lines;
    int mismatches;
    byte unsigned mask[];
    int unsigned pix[];
    if (!random_get(eye, frame, seen)) begin
      return;
    end
    if (env.release_mask(eye, frame, random_cfg_b[eye].width, random_cfg_b[eye].height, mask) != 0)
    begin
      random_merge(eye, frame, pose_b ? random_cfg_b[eye] : random_cfg_a[eye],
                   pose_b ? 0 : random_cfg_b[eye].height, pix);
    end else begin
      pix = pose_b ? random_pix_b[eye] : random_pix_a[eye];
    end
    mismatches = random_compare(eye, frame, seen, pix, pose_b ? random_cfg_b[eye].sharp_en :
                                random_cfg_a[eye].sharp_en, 1'b0, fill_beats, undefined_lines);
    random_account(eye, frame, mismatches, fill_beats, undefined_lines, pose_b ? "pose B" :
                   "pose A");
  endfunction

  // The frames around the commit must show pose A up to a slice start and
  // pose B from it on, across both frames.
  function automatic void random_check_switch(input int eye, input int frame);
    int unsigned seen[2][];
    int unsigned pix[2][];
    int slices = random_height / RANDOM_SLICE_LINES;
    int found = -1;
    int best = -1;
    int best_misses = 0;
    int fill_beats[2];
    int undefined_lines[2];
    string splits = "";
    if (!random_get(eye, frame, seen[0]) || !random_get(eye, frame + 1, seen[1])) begin
      return;
    end

    for (int s = 0; s <= 2 * slices; s++) begin
      int misses = 0;
      int fill_split[2];
      int undefined_split[2];
      for (int f = 0; f < 2; f++) begin
        random_merge(eye, frame + f, random_cfg_b[eye], RANDOM_SLICE_LINES * (s - f * slices),
                     pix[f]);
        misses += random_compare(eye, frame + f, seen[f], pix[f], random_cfg_b[eye].sharp_en,
                                 1'b1, fill_split[f], undefined_split[f]);
      end
      if (misses == 0) begin
        splits = {splits, $sformatf(" %0d", s)};
        if (found < 0) begin
          found = s;
          fill_beats = fill_split;
          undefined_lines = undefined_split;
        end
      end else if (best < 0 || misses < best_misses) begin
        best = s;
        best_misses = misses;
      end
    end

    // The slice that takes the commit must have started by the time
    // POSE_COMMIT falls, so it is at most the lead ahead of the sink then.
    if (found >= 0 && random_commit_mask[eye]) begin
      env.checks_done++;
      if (RANDOM_SLICE_LINES * found > random_sent_at_clear[eye] + RANDOM_LEAD_LINES + 2) begin
        env.check_fail($sformatf("seed %0d episode %0d eye %0d: POSE_COMMIT fell with %0d lines sent, but pose B starts at line %0d",
                                 random_seed, random_episode, eye, random_sent_at_clear[eye],
                                 RANDOM_SLICE_LINES * found));
      end
    end

    if (found >= 0) begin
      note($sformatf("seed %0d episode %0d eye %0d: pose B from slice %0d of frame %0d (splits%s of %0d match)",
                     random_seed, random_episode, eye, found % slices, frame + found / slices,
                     splits, 2 * slices + 1));
      for (int f = 0; f < 2; f++) begin
        random_account(eye, frame + f, 0, fill_beats[f], undefined_lines[f], "commit");
      end
      return;
    end

    // report against the closest split
    $display("seed %0d episode %0d eye %0d: no slice split of frames %0d and %0d matches, closest at slice %0d with %0d pixels",
             random_seed, random_episode, eye, frame, frame + 1, best, best_misses);
    for (int f = 0; f < 2; f++) begin
      int misses;
      random_merge(eye, frame + f, random_cfg_b[eye], RANDOM_SLICE_LINES * (best - f * slices),
                   pix[f]);
      misses = random_compare(eye, frame + f, seen[f], pix[f], random_cfg_b[eye].sharp_en, 1'b0,
                              fill_beats[f], undefined_lines[f]);
      random_account(eye, frame + f, misses, fill_beats[f], undefined_lines[f], "commit");
    end
  endfunction

  // Check every frame that has ended and has its expectation.
  function automatic void random_service();
    for (int e = 0; e < 2; e++) begin
      int frame = random_next_frame[e];
      if (!random_eyes[e] || frame >= frames_of(e)) begin
        continue;
      end
      if (frame < random_switch_frame[e]) begin
        random_check_one(e, frame, 1'b0);
        random_next_frame[e]++;
      end else if (frame == random_switch_frame[e]) begin
        if (random_have_b && frames_of(e) > frame + 1) begin
          random_check_switch(e, frame);
          random_next_frame[e] += 2;
        end
      end else if (random_have_b) begin
        random_check_one(e, frame, 1'b1);
        random_next_frame[e]++;
      end
    end
  endfunction

  function automatic void random_expect(input int eye, input bit pose_b);
    bit prot[];
    if (pose_b) begin
      random_compose(random_cfg_b[eye], random_wide_b[eye], random_prot_b[eye]);
      slr_ref_pkg::sharpen_frame(random_cfg_b[eye], random_wide_b[eye], random_prot_b[eye],
                                 random_pix_b[eye], prot);
    end else begin
      random_compose(random_cfg_a[eye], random_wide_a[eye], random_prot_a[eye]);
      slr_ref_pkg::sharpen_frame(random_cfg_a[eye], random_wide_a[eye], random_prot_a[eye],
                                 random_pix_a[eye], prot);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // waits that keep checking frames

  task automatic random_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      random_service();
    end
  endtask

  // Wait until every shown eye has sent the given number of frames, counted
  // from the episode start or, with more set, from now.
  task automatic random_until_frames(input int count, input bit more = 1'b0);
    int target[2];
    bit done;
    for (int e = 0; e < 2; e++) begin
      target[e] = (more ? frames_of(e) : first_frame[e]) + count;
    end
    do begin
      @(posedge clk);
      random_service();
      done = 1'b1;
      for (int e = 0; e < 2; e++) begin
        if (random_eyes[e] && frames_of(e) < target[e]) begin
          done = 1'b0;
        end
      end
    end while (!done);
  endtask

  // ---------------------------------------------------------------------------
  // episode

  task automatic random_writeback(input longint unsigned dst);
    eye_e eye = random_eyes[0] && (!random_eyes[1] || random_chance(50)) ? LEFT : RIGHT;
    scale_e scale = scale_e'(random_range(0, 3));
    tex_fmt_e fmt = random_chance(50) ? RGBA8 : RGB10A2;
    int width = random_width >> scale;
    int height = random_height >> scale;
    int pitch = ((4 * width + 63) / 64) * 64 + 64 * random_range(0, 1);
    string what = $sformatf("seed %0d episode %0d writeback of eye %0d at 1/%0d in %s",
                            random_seed, random_episode, eye, 1 << scale, fmt.name());
    logic [31:0] cons;
    logic [31:0] status;
    bit done = 1'b0;

    note($sformatf("%s to 0x%010h, pitch %0d", what, dst, pitch));
    wb_submit(RANDOM_WB_CTX, eye, scale, fmt, dst, pitch, 16'h700 + random_episode);

    // poll the ring while the display frames are checked
    for (int poll = 0; poll < RANDOM_WB_POLLS && !done; poll++) begin
      reg_read(env.caddr(RANDOM_WB_CTX, C_RING_CONS), cons);
      reg_read(env.caddr(RANDOM_WB_CTX, C_STATUS), status);
      if (cons[15:0] == 16'd1) begin
        done = 1'b1;
      end else if (status[CSTAT_HALTED]) begin
        break;
      end else begin
        random_cycles(300);
      end
    end
    if (!done) begin
      env.check_fail($sformatf("%s did not complete (C_STATUS 0x%0h)", what, status));
      return;
    end
    wb_check_done(RANDOM_WB_CTX, 1, width, height, what);
    void'(env.check_wb_image(what, random_cfg_b[eye], scale, fmt, RANDOM_WB_CTX, dst, pitch,
                             WB_GUARD));
  endtask

  // Poll POSE_COMMIT until the bit of every committed eye falls, and note
  // how many lines of the commit frame each sink had sent by then.
  task automatic random_commit_wait(input bit [1:0] mask);
    logic [31:0] data;
    bit [1:0] pending = mask;
    random_commit_mask = mask;
    for (int poll = 0; poll < 6000 && pending != 2'b00; poll++) begin
      reg_read(env.gaddr(G_POSE_COMMIT), data);
      for (int e = 0; e < 2; e++) begin
        if (pending[e] && !data[e]) begin
          pending[e] = 1'b0;
          random_sent_at_clear[e] = (frames_of(e) - random_switch_frame[e]) * random_height +
              (e == 0 ? sink0.line : sink1.line);
          note($sformatf("POSE_COMMIT.EYE%0d falls with %0d lines of frame %0d on sent", e,
                         random_sent_at_clear[e], random_switch_frame[e]));
        end
      end
      random_cycles(8);
    end
    env.checks_done++;
    if (pending != 2'b00) begin
      env.check_fail($sformatf("seed %0d episode %0d: POSE_COMMIT still reads %02b", random_seed,
                               random_episode, pending));
      for (int e = 0; e < 2; e++) begin
        random_sent_at_clear[e] = 1 << 20;
      end
    end
  endtask

  task automatic random_run_episode();
    int contexts;
    bit sbs;
    bit wb;
    bit [1:0] commit_mask;
    int slices;
    int boundary;
    int target_line;
    int lead_eye;
    longint unsigned start_cycle = cycle;

    // fresh block, memory pattern and scoreboards
    mem.seed = random_next() | 1;
    block_reset(4, 1'b1);
    env.rd_ranges.delete();
    env.wr_ranges.delete();
    env.wb_images.delete();
    mem.set_latency(150, 400);
    mem.set_backpressure(random_range(0, 20), random_range(0, 20), random_range(0, 20),
                         random_range(0, 20), random_range(0, 20));
    random_have_b = 1'b0;
    random_commit_mask = 2'b00;
    random_fill_list = '{"", ""};

    // panel, layout and colours
    random_width = 16 * random_range(2, 6);
    random_height = 16 * random_range(2, 5);
    sbs = random_chance(30);
    random_eyes = (sbs || random_chance(70)) ? 2'b11 : (random_chance(50) ? 2'b01 : 2'b10);
    env.underrun_color = random_color();
    panel_setup(random_width, random_height, sbs);
    env.bg_color(LEFT, random_color());
    env.bg_color(RIGHT, random_color());
    if (random_chance(50)) begin
      env.yuv_setup(RANDOM_BT709, 64, 512, random_chance(50), random_chance(50));
    end else begin
      env.yuv_setup(RANDOM_BT601, 64, 512, random_chance(50), random_chance(50));
    end
    note($sformatf("seed %0d episode %0d: panel %0dx%0d, %s, eyes %02b, underrun colour 0x%08h",
                   random_seed, random_episode, random_width, random_height,
                   sbs ? "side-by-side" : "two panels", random_eyes, env.underrun_color));

    // real-time contexts and the writeback context
    contexts = random_range(1, 3);
    for (int c = 0; c < contexts; c++) begin
      ctx_open(c, .ways(RANDOM_WAYS[random_range(0, 7)]), .sid(8'(8'h20 + 8 * c + random_episode)),
               .prot(random_chance(25) ? SECURE : NONSECURE), .out_cap(random_range(32, 64)),
               .fill(random_next()));
    end
    wb = random_chance(50);
    if (wb) begin
      wb_job_ctx(RANDOM_WB_CTX, 8'(8'h70 + random_episode), NONSECURE);
    end

    // layers, meshes and sharpen of each shown eye
    for (int e = 0; e < 2; e++) begin
      if (!random_eyes[e]) begin
        continue;
      end
      random_layers[e] = random_range(1, 4);
      for (int l = 0; l < random_layers[e]; l++) begin
        random_layer(eye_e'(e), l, contexts);
      end
      random_sharpen(eye_e'(e));
    end
    for (int c = 0; c < contexts; c++) begin
      for (int e = 0; e < 2; e++) begin
        if (random_eyes[e]) begin
          env.bind_commit(c, eye_e'(e));
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (random_eyes[e]) begin
        env.pose_commit(eye_e'(e));
        random_cfg_a[e] = env.active_cfg[e];
        random_cfg_b[e] = env.active_cfg[e];
        random_expect(e, 1'b0);
      end
    end

    // start both outputs from a cold cache
    sink_timing_hz(120);
    apb_flush();
    engine_start(random_eyes);
    for (int e = 0; e < 2; e++) begin
      random_next_frame[e] = first_frame[e];
      random_switch_frame[e] = first_frame[e] + 1;
    end
    random_until_frames(1);

    // new poses of the eyes that commit
    commit_mask = random_eyes & 2'(random_range(1, 3));
    if (commit_mask == 2'b00) begin
      commit_mask = random_eyes;
    end
    for (int e = 0; e < 2; e++) begin
      if (commit_mask[e]) begin
        for (int l = 0; l < random_layers[e]; l++) begin
          if (random_chance(80)) begin
            note($sformatf("eye %0d layer %0d pose B: %s", e, l, random_pose(eye_e'(e), l)));
          end
        end
      end
    end
    apb_flush();
    for (int e = 0; e < 2; e++) begin
      if (commit_mask[e]) begin
        random_cfg_b[e] = env.active_cfg[e];
        for (int l = 0; l < 4; l++) begin
          random_cfg_b[e].layer[l].h = env.shadow_cfg[e].layer[l].h;
          random_cfg_b[e].layer[l].x0 = env.shadow_cfg[e].layer[l].x0;
          random_cfg_b[e].layer[l].y0 = env.shadow_cfg[e].layer[l].y0;
          random_cfg_b[e].layer[l].x1 = env.shadow_cfg[e].layer[l].x1;
          random_cfg_b[e].layer[l].y1 = env.shadow_cfg[e].layer[l].y1;
        end
        random_expect(e, 1'b1);
      end else if (random_eyes[e]) begin
        random_wide_b[e] = random_wide_a[e];
        random_prot_b[e] = random_prot_a[e];
        random_pix_b[e] = random_pix_a[e];
      end
    end
    random_have_b = 1'b1;

    // Aim the commit a few lines before the sink reaches a slice start,
    // where the scheduler issues that slice.
    slices = random_height / RANDOM_SLICE_LINES;
    boundary = random_range(1, slices);
    target_line = RANDOM_SLICE_LINES * boundary - RANDOM_LEAD_LINES + random_range(-2, 1);
    if (target_line < 0) begin
      target_line = 0;
    end
    lead_eye = random_eyes[0] ? 0 : 1;
    while (frames_of(lead_eye) == first_frame[lead_eye] + 1 &&
           (lead_eye == 0 ? sink0.line : sink1.line) < target_line) begin
      @(posedge clk);
      random_service();
    end
    random_cycles(random_range(0, 2 * random_width));
    env.reg_write(env.gaddr(G_POSE_COMMIT), 32'(commit_mask));
    apb_flush();
    for (int e = 0; e < 2; e++) begin
      if (commit_mask[e]) begin
        env.pose_take(e);
      end
    end
    note($sformatf("pose commit of eyes %02b at sink line %0d of frame %0d, aimed at line %0d before slice %0d",
                   commit_mask, lead_eye == 0 ? sink0.line : sink1.line, frames_of(lead_eye),
                   target_line, boundary));
    random_commit_wait(commit_mask);

    // writeback of the new poses once they are shown, then one more frame
    random_until_frames(3);
    if (wb) begin
      random_writeback(WB_IMAGES + 64'(random_episode) * 64'h10_0000);
    end
    random_until_frames(1, 1'b1);
    random_cycles(4);
    for (int e = 0; e < 2; e++) begin
      if (random_eyes[e]) begin
        note($sformatf("seed %0d episode %0d eye %0d: underrun beats per frame%s", random_seed,
                       random_episode, e, random_fill_list[e]));
      end
    end
    note($sformatf("seed %0d episode %0d took %0d cycles", random_seed, random_episode,
                   cycle - start_cycle));
  endtask

  task automatic test_random();
    int episodes = 8;
    if (!$value$plusargs("SEED=%d", random_seed)) begin
      random_seed = 1;
    end
    void'($value$plusargs("EPISODES=%d", episodes));
    if (!$test$plusargs("WATCHDOG=")) begin
      watchdog_cycles = 10_000_000;
    end
    random_state = 32'(random_seed) * 32'h9E37_79B9 + 32'h2545_F491;
    $display("random seed %0d, %0d episodes", random_seed, episodes);

    for (random_episode = 0; random_episode < episodes; random_episode++) begin
      random_run_episode();
    end

    note($sformatf("seed %0d: %0d frames compared, %0d differ from the model, %0d with underrun beats (%0d beats), %0d lines undefined after a skip",
                   random_seed, random_frames_checked, random_frames_failed, random_fill_frames,
                   random_fill_beats, random_undefined_lines));
    if (random_frames_checked == 0) begin
      env.check_fail($sformatf("seed %0d compared no frame", random_seed));
    end
  endtask

  task automatic run_random_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_random": test_random();
      default: run_random_iso_test(name, found);
    endcase
  endtask
