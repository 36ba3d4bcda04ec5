// Column grouping and start-up tests

  localparam int GROUP_BT709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};
  localparam int GROUP_YUV_W = 45;
  localparam int GROUP_YUV_H = 37;
  localparam int GROUP_YUV_PITCH = 128;

  // one megabyte per surface, so no two layers share a read range
  function automatic longint unsigned group_tex(input int index);
    return 40'h82_0000_0000 + longint'(index) * 40'h10_0000;
  endfunction

  function automatic longint unsigned group_mesh(input int index);
    return 40'h83_0000_0000 + longint'(index) * 40'h10_0000;
  endfunction

  function automatic int group_pitch(input int texels);
    return ((4 * texels + 63) / 64) * 64;
  endfunction

  // ---------------------------------------------------------------------------
  // scan start and fill beats of every frame at the ports

  longint unsigned group_scan_start[2][$];
  int              group_fill[2][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        if (disp_tvalid[e] && disp_tready[e]) begin
          int last;
          if (disp_tuser[e]) begin
            group_scan_start[e].push_back(cycle);
            group_fill[e].push_back(0);
          end
          last = group_fill[e].size() - 1;
          if (last >= 0 && disp_tdata[e][29:0] == env.underrun_color[29:0] &&
              disp_tdata[e][59:30] == env.underrun_color[29:0]) begin
            group_fill[e][last]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // layer setups

  // Place the three warp kinds over one rectangle: a YUV layer at the bottom,
  // then translucent mesh-mode and homography-only layers, so every pixel in
  // the rectangle depends on all three.
  task automatic group_mix_eye(input eye_e eye, input int ctx_yuv, input int ctx_mesh,
                               input int first, input int rect[4]);
    hmat_t h;
    int width = env.shadow_cfg[eye].width;
    int height = env.shadow_cfg[eye].height;
    int tex_w = width + width / 4;
    int tex_h = height + height / 4;
    int pitch = group_pitch(tex_w);
    longint unsigned luma = group_tex(first);
    longint unsigned chroma = group_tex(first + 1);
    longint unsigned mesh_tex = group_tex(first + 2);
    longint unsigned top_tex = group_tex(first + 3);
    longint unsigned mesh = group_mesh(eye);

    // fill the surfaces
    yuv_fill(luma, chroma, GROUP_YUV_PITCH, GROUP_YUV_W, GROUP_YUV_H);
    env.fill_texture(RGBA8, mesh_tex, pitch, tex_w, tex_h, 1);
    env.fill_texture(RGB10A2, top_tex, pitch, tex_w, tex_h, 3);
    mesh_reference_barrel(mesh, width, height);

    // bind YUV, mesh and homography layers
    layer_bind(ctx_yuv, .eye(eye), .layer(0), .fmt(YUV420), .base(luma), .pitch(GROUP_YUV_PITCH),
               .w(GROUP_YUV_W), .h(GROUP_YUV_H), .chroma(chroma), .border(32'hFF20_80E0));
    make_homography(h, 3.0, 0.7, width / 2.0, height / 2.0, GROUP_YUV_W / 2.0,
                    GROUP_YUV_H / 2.0);
    pose_write(.eye(eye), .h(h), .layer(0), .x0(rect[0]), .y0(rect[1]), .x1(rect[2]),
               .y1(rect[3]));
    layer_bind(ctx_mesh, .eye(eye), .layer(1), .fmt(RGBA8), .base(mesh_tex), .pitch(pitch),
               .w(tex_w), .h(tex_h), .mesh(mesh), .warp(MESH), .border(32'h8040_2010));
    make_homography(h, -6.0, 1.05, width / 2.0, height / 2.0, tex_w / 2.0, tex_h / 2.0);
    pose_write(.eye(eye), .h(h), .layer(1), .x0(rect[0]), .y0(rect[1]), .x1(rect[2]),
               .y1(rect[3]));
    layer_bind(ctx_yuv, .eye(eye), .layer(2), .fmt(RGB10A2), .base(top_tex), .pitch(pitch),
               .w(tex_w), .h(tex_h), .warp(HOMOGRAPHY), .border(32'h4010_2030));
    make_homography(h, 9.0, 0.95, width / 2.0, height / 2.0, tex_w / 2.0, tex_h / 2.0);
    pose_write(.eye(eye), .h(h), .layer(2), .x0(rect[0]), .y0(rect[1]), .x1(rect[2]),
               .y1(rect[3]));
  endtask

  // Two homography-only layers, an opaque one under a translucent one
  task automatic group_pair_eye(input eye_e eye, input int ctx, input int first);
    hmat_t h;
    int width = env.shadow_cfg[eye].width;
    int height = env.shadow_cfg[eye].height;
    int tex_w = width + width / 4;
    int tex_h = height + height / 4;
    int pitch = group_pitch(tex_w);
    env.fill_texture(RGBA8, group_tex(first), pitch, tex_w, tex_h, 0);
    env.fill_texture(RGBA8, group_tex(first + 1), pitch, tex_w, tex_h, 1);
    layer_bind(ctx, .eye(eye), .layer(0), .fmt(RGBA8), .base(group_tex(first)), .pitch(pitch),
               .w(tex_w), .h(tex_h), .border(32'hFF60_3090));
    make_homography(h, eye == LEFT ? 4.0 : -3.0, 1.1, width / 2.0, height / 2.0, tex_w / 2.0,
                    tex_h / 2.0);
    pose_write(.eye(eye), .h(h), .layer(0), .commit(1'b0));
    layer_bind(ctx, .eye(eye), .layer(1), .fmt(RGBA8), .base(group_tex(first + 1)),
               .pitch(pitch), .w(tex_w), .h(tex_h), .border(32'h8020_4060));
    make_homography(h, eye == LEFT ? -7.0 : 8.0, 0.9, width / 2.0, height / 2.0, tex_w / 2.0,
                    tex_h / 2.0);
    pose_write(.eye(eye), .h(h), .layer(1), .commit(1'b0));
  endtask

  // Set the rectangle of one layer, keeping its pose.
  task automatic group_rect(input eye_e eye, input int layer, input int x0, input int y0,
                            input int x1, input int y1);
    pose_write(.eye(eye), .h(env.shadow_cfg[eye].layer[layer].h), .layer(layer), .x0(x0),
               .y0(y0), .x1(x1), .y1(y1), .commit(1'b0));
  endtask

  // Compare the last n frames of each enabled output with the model.
  task automatic group_check_last(input int frames);
    for (int e = 0; e < 2; e++) begin
      if (env.eyes_on[e] || env.layout_sbs) begin
        for (int f = frames_of(e) - frames; f < frames_of(e); f++) begin
          check_frame(.eye(eye_e'(e)), .tol_lsb(TOL), .frame(f));
        end
      end
    end
  endtask

  // No frame after the cold one may carry fill, including frames not compared.
  task automatic group_check_fill();
    for (int e = 0; e < 2; e++) begin
      int late = 0;
      for (int f = 1; f < group_fill[e].size(); f++) begin
        late += group_fill[e][f];
      end
      note($sformatf("output %0d: %0d frames, %0d underrun beats after the cold frame", e,
                     group_fill[e].size(), late));
      env.checks_done++;
      if (late != 0) begin
        env.check_fail($sformatf("output %0d sent %0d underrun beats after the cold frame", e,
                                 late));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // tests

  // Layers of every warp kind end at the right edge of a panel whose width
  // leaves a remainder of 0, 2 or 4 columns against a group of six.
  task automatic test_group_width(input int width);
    hmat_t h;
    localparam int HEIGHT = 48;
    int tex_w = width + width / 4;
    int tex_h = 64;
    int pitch = group_pitch(tex_w);
    watchdog_cycles = 600_000;
    note($sformatf("panel width %0d, %0d columns past the last group of six", width, width % 6));

    panel_setup(width, HEIGHT);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 60, 20));
    env.yuv_setup(GROUP_BT709, 64, 512, 1'b0, 1'b0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h20), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h21), .prot(NONSECURE), .out_cap(48));

    // eye 0: homography layers over the full width, to the edge and past it
    env.fill_texture(RGBA8, group_tex(0), pitch, tex_w, tex_h, 0);
    env.fill_texture(RGB10A2, group_tex(1), 256, 48, 48, 1);
    env.fill_texture(RGBA8, group_tex(2), 256, 48, 48, 1);
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(group_tex(0)), .pitch(pitch),
               .w(tex_w), .h(tex_h), .border(32'hFF30_6090));
    make_homography(h, 6.0, 1.1, width / 2.0, HEIGHT / 2.0, tex_w / 2.0, tex_h / 2.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGB10A2), .base(group_tex(1)), .pitch(256),
               .w(48), .h(48), .border(32'h4020_1008));
    make_homography(h, -9.0, 0.9, width - 17.5, HEIGHT / 2.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(13), .y0(7), .x1(width), .y1(HEIGHT - 5));
    layer_bind(0, .eye(LEFT), .layer(2), .fmt(RGBA8), .base(group_tex(2)), .pitch(256), .w(48),
               .h(48), .border(32'h80FF_8000));
    make_homography(h, 2.0, 1.0, width - 2.5, HEIGHT / 2.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(width - 5), .y0(0), .x1(4095), .y1(HEIGHT));

    // eye 1: mesh, YUV and homography layers, each reaching the edge
    mesh_reference_barrel(group_mesh(1), width, HEIGHT);
    env.fill_texture(RGBA8, group_tex(3), pitch, tex_w, tex_h, 2);
    yuv_fill(group_tex(4), group_tex(5), GROUP_YUV_PITCH, GROUP_YUV_W, GROUP_YUV_H);
    env.fill_texture(RGBA8, group_tex(6), 256, 48, 48, 3);
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(group_tex(3)), .pitch(pitch),
               .w(tex_w), .h(tex_h), .mesh(group_mesh(1)), .warp(MESH), .border(32'hFF30_A050));
    make_homography(h, -4.0, 1.0, width / 2.0, HEIGHT / 2.0, tex_w / 2.0, tex_h / 2.0);
    pose_write(.eye(RIGHT), .h(h), .layer(0));
    layer_bind(1, .eye(RIGHT), .layer(1), .fmt(YUV420), .base(group_tex(4)),
               .pitch(GROUP_YUV_PITCH), .w(GROUP_YUV_W), .h(GROUP_YUV_H), .chroma(group_tex(5)),
               .border(32'hFF20_80E0));
    make_homography(h, 3.0, 0.8, width - 11.5, HEIGHT / 2.0, GROUP_YUV_W / 2.0,
                    GROUP_YUV_H / 2.0);
    pose_write(.eye(RIGHT), .h(h), .layer(1), .x0(width - 23), .y0(3), .x1(width),
               .y1(HEIGHT - 2));
    layer_bind(1, .eye(RIGHT), .layer(2), .fmt(RGBA8), .base(group_tex(6)), .pitch(256),
               .w(48), .h(48), .border(32'h6010_2040));
    make_homography(h, 8.0, 1.2, width / 2.0, HEIGHT / 2.0, 24.0, 24.0);
    pose_write(.eye(RIGHT), .h(h), .layer(2), .x0(1), .y0(1), .x1(width), .y1(HEIGHT - 1));

    run_frames(3, .hz(60));
    group_check_last(3);
    group_check_fill();
  endtask

  // YUV, mesh-mode and homography-only layers over the same pixels of one eye
  task automatic test_group_mix();
    int rect[4] = '{5, 3, 75, 61};
    watchdog_cycles = 600_000;
    panel_setup(80, 64);
    env.bg_color(LEFT, pix_word(100, 0, 200));
    env.yuv_setup(GROUP_BT709, 64, 512, 1'b0, 1'b0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h22), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h23), .prot(NONSECURE), .out_cap(48));
    group_mix_eye(LEFT, 0, 1, 0, rect);
    run_frames(3, .hz(60));
    group_check_last(3);
    group_check_fill();
  endtask

  // Every pair of start and end columns within a group of six, four pairs per
  // round on the two layers of each eye, with odd and even start rows
  task automatic test_group_rects();
    localparam int WIDTH = 64;
    localparam int HEIGHT = 48;
    watchdog_cycles = 1_500_000;
    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h24), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h25), .prot(NONSECURE), .out_cap(48));
    group_pair_eye(LEFT, 0, 0);
    group_pair_eye(RIGHT, 1, 2);

    for (int round = 0; round < 9; round++) begin
      string rects = "";
      for (int slot = 0; slot < 4; slot++) begin
        eye_e eye = eye_e'(slot / 2);
        int layer = slot % 2;
        int pair = 4 * round + slot;
        int x0 = (layer == 0 ? 6 : 18) + pair % 6;
        int x1 = (layer == 0 ? 54 : 36) + pair / 6;
        int y0 = 3 + round + 4 * layer + slot / 2;
        int y1 = HEIGHT - 3 - round - 6 * layer;
        group_rect(eye, layer, x0, y0, x1, y1);
        rects = {rects, $sformatf(" [%0d,%0d)x[%0d,%0d)", x0, x1, y0, y1)};
      end
      env.pose_commit(LEFT);
      env.pose_commit(RIGHT);
      note($sformatf("round %0d rectangles%s", round, rects));

      // The frame after the commit may mix poses, so check the one after it.
      run_frames(2);
      group_check_last(1);
    end
    group_check_fill();
  endtask

  // Side-by-side layout with the three warp kinds on eye 0 and odd
  // rectangles on eye 1
  task automatic test_group_sbs();
    int rect[4] = '{5, 3, 75, 45};
    watchdog_cycles = 600_000;
    panel_setup(80, 48, 1'b1);
    env.bg_color(LEFT, pix_word(100, 0, 200));
    env.bg_color(RIGHT, pix_word(0, 200, 100));
    env.yuv_setup(GROUP_BT709, 64, 512, 1'b1, 1'b1);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h26), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h27), .prot(NONSECURE), .out_cap(48));
    ctx_open(2, .ways(8'b1111_0000), .sid(8'h28), .prot(NONSECURE), .out_cap(48));
    group_mix_eye(LEFT, 0, 1, 0, rect);
    group_pair_eye(RIGHT, 2, 4);
    group_rect(RIGHT, 0, 7, 5, 71, 43);
    group_rect(RIGHT, 1, 20, 9, 80, 48);
    env.pose_commit(RIGHT);
    run_frames(3, .hz(60));
    group_check_last(3);
    group_check_fill();
  endtask

  // Writeback at every scale and both formats of an eye 80 pixels wide, so
  // the image is 80, 40, 20 and 10 pixels wide. The jobs and the display are
  // not secure, so the band shows black in both.
  task automatic test_group_wb();
    hmat_t h;
    localparam int SIZE = 80;
    int rect[4] = '{9, 7, 71, 61};
    int tex_w = SIZE + SIZE / 4;
    int pitch = group_pitch(tex_w);
    watchdog_cycles = 2_000_000;
    panel_setup(SIZE, SIZE);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.yuv_setup(GROUP_BT709, 64, 512, 1'b0, 1'b0);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h29), .prot(NONSECURE), .out_cap(64));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h2A), .prot(SECURE), .out_cap(32));
    wb_job_ctx(2, 8'h72, NONSECURE);
    group_mix_eye(LEFT, 0, 0, 0, rect);

    // protected band of a secure context along the top right
    env.fill_texture(RGBA8, group_tex(8), pitch, tex_w, tex_w, 0);
    layer_bind(1, .eye(LEFT), .layer(3), .fmt(RGBA8), .base(group_tex(8)), .pitch(pitch),
               .w(tex_w), .h(tex_w), .protect(1'b1), .border(32'hFF30_6090));
    make_homography(h, 5.0, 1.1, SIZE / 2.0, SIZE / 2.0, tex_w / 2.0, tex_w / 2.0);
    pose_write(.eye(LEFT), .h(h), .layer(3), .x0(31), .y0(0), .x1(SIZE), .y1(13));
    run_frames(1, .hz(60));

    for (int i = 0; i < 8; i++) begin
      scale_e scale = scale_e'(i % 4);
      tex_fmt_e fmt = (i < 4) ? RGBA8 : RGB10A2;
      int width = SIZE >> scale;
      int height = SIZE >> scale;
      int wb_pitch = group_pitch(width) + 64 * (i % 2);
      longint unsigned dst = WB_IMAGES + 64'(i) * 64'h10_0000;
      string what = $sformatf("job %0d (scale 1/%0d, %s, %0d pixels wide)", i, 1 << scale,
                              fmt == RGBA8 ? "RGBA8" : "RGB10A2", width);
      bit done;
      note($sformatf("%s to 0x%010h, pitch %0d", what, dst, wb_pitch));
      wb_submit(2, LEFT, scale, fmt, dst, wb_pitch, 16'h300 + i);
      wb_wait(2, i + 1, 400, done);
      if (!done) begin
        env.check_fail($sformatf("%s did not complete", what));
        break;
      end
      wb_check_done(2, i + 1, width, height, what);
      void'(env.check_wb_image(what, env.active_cfg[0], scale, fmt, 2, dst, wb_pitch, WB_GUARD));
      wb_clear_done(2);
    end

    run_frames(2);
    group_check_last(2);
    group_check_fill();
  endtask

  // Report and check one frame of the start-up test as soon as it is out,
  // because the sink keeps only the last four.
  task automatic group_start_frame(input int eye, input int frame, input longint unsigned enable_cycle,
                                   input int unsigned exp_pix[], input bit exp_prot[],
                                   inout int late_frames);
    int unsigned seen[];
    bit after;
    if (group_scan_start[eye].size() <= frame) begin
      env.check_fail($sformatf("output %0d frame %0d has no first beat", eye, frame));
      return;
    end
    after = group_scan_start[eye][frame] > enable_cycle;
    if (after) begin
      $display("output %0d frame %0d: scan starts %0d cycles after ENGINE_EN, %0d underrun beats",
               eye, frame, group_scan_start[eye][frame] - enable_cycle, group_fill[eye][frame]);
    end else begin
      $display("output %0d frame %0d: scan starts %0d cycles before ENGINE_EN, %0d underrun beats",
               eye, frame, enable_cycle - group_scan_start[eye][frame], group_fill[eye][frame]);
    end
    env.checks_done++;
    if (after && group_fill[eye][frame] != 0) begin
      late_frames++;
      env.check_fail($sformatf("output %0d frame %0d began after the enable and has %0d underrun beats",
                               eye, frame, group_fill[eye][frame]));
    end
    if (!((eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen))) begin
      env.check_fail($sformatf("output %0d frame %0d is not held by the sink", eye, frame));
      return;
    end
    void'(env.compare_frame(eye, frame, seen, exp_pix, exp_prot, TOL, 0, -1, 1'b0, 1'b1));
  endtask

  // Both eyes start cold at a load the engine sustains, with no best-effort
  // work. Every frame whose scan starts after ENGINE_EN is set must arrive
  // without an underrun beat, the first frame included.
  task automatic test_start_underrun();
    hmat_t h;
    localparam int FRAMES = 4;
    longint unsigned enable_cycle;
    int late_frames = 0;
    int checked[2] = '{0, 0};
    int unsigned exp_pix[2][];
    bit exp_prot[2][];
    watchdog_cycles = 600_000;
    panel_setup(128, 128);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 80, 40));
    env.fill_texture(RGBA8, group_tex(0), 640, 160, 160, 0);
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    for (int e = 0; e < 2; e++) begin
      layer_bind(0, .eye(eye_e'(e)), .layer(0), .fmt(RGBA8), .base(group_tex(0)), .pitch(640),
                 .w(160), .h(160));
      make_homography(h, e == 0 ? 5.0 : -5.0, 1.0, 64.0, 64.0, 80.0, 80.0);
      pose_write(.eye(eye_e'(e)), .h(h));
    end
    sink_timing(173, 192, 576);
    for (int e = 0; e < 2; e++) begin
      env.render(e, env.active_cfg[e], exp_pix[e], exp_prot[e]);
    end

    // enable once the setup has been written
    apb_flush();
    engine_start(2'b11);
    apb_flush();
    enable_cycle = cycle;
    note($sformatf("ENGINE_EN set by cycle %0d", enable_cycle));

    // check each frame of both outputs as it ends
    while (checked[0] < FRAMES || checked[1] < FRAMES) begin
      @(posedge clk);
      for (int e = 0; e < 2; e++) begin
        if (checked[e] < FRAMES && frames_of(e) > checked[e]) begin
          group_start_frame(e, checked[e], enable_cycle, exp_pix[e], exp_prot[e], late_frames);
          checked[e]++;
        end
      end
    end
    note($sformatf("%0d frames with underrun beats after the enable (bound 0)", late_frames));
  endtask

  // ---------------------------------------------------------------------------

  task automatic run_group_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_group_width48": test_group_width(48);
      "top_group_width64": test_group_width(64);
      "top_group_width80": test_group_width(80);
      "top_group_mix": test_group_mix();
      "top_group_rects": test_group_rects();
      "top_group_sbs": test_group_sbs();
      "top_group_wb": test_group_wb();
      "top_start_underrun": test_start_underrun();
      default: found = 1'b0;
    endcase
  endtask
