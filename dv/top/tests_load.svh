// Latency margin and writeback share runs

  localparam int MARGIN_LAT_MIN = 165;
  localparam int MARGIN_LAT_MAX = 440;

  localparam longint unsigned LOAD_TEX = 40'h8E_0000_0000;
  localparam longint unsigned LOAD_QUAD_TEX = 40'h8E_1000_0000;
  localparam longint unsigned LOAD_MESH = 40'h8E_2000_0000;
  localparam int LOAD_TEX_SIZE = 384;
  localparam int LOAD_TEX_PITCH = 4 * LOAD_TEX_SIZE;
  localparam int LOAD_QUAD_SIZE = 64;
  localparam int LOAD_QUAD_PITCH = 4 * LOAD_QUAD_SIZE;
  localparam real LOAD_MESH_STEP = 1.5;
  localparam int LOAD_WINDOW = 200_000;
  localparam int LOAD_HALF_WINDOW = 100_000;
  localparam int LOAD_SETTLE = 20_000;
  localparam int LOAD_STEP = 2_000;
  localparam int LOAD_PENDING = 6;
  localparam int LOAD_JOB_WATCHDOG_US = 400;
  localparam int LOAD_DRAIN_CYCLES = 2_000_000;

  // Offsets of the red and blue channels from green, in panel pixels
  localparam real LOAD_SPREAD_X = 40.0;
  localparam real LOAD_SPREAD_Y = 24.0;

  // ---------------------------------------------------------------------------
  // target 1 load with longer reads

  // Run the load of top_target1_short with every read latency drawn 10%
  // longer. The memory keeps its seed, so the two runs differ only in the
  // latency bounds.
  task automatic test_target1_margin();
    int width = 2160;
    int height = 128;
    int slices = 8;
    int jobs = 12;
    mem.set_latency(MARGIN_LAT_MIN, MARGIN_LAT_MAX);
    $display("margin: read latency drawn from %0d to %0d cycles (150 to 400 in top_target1_short)",
             MARGIN_LAT_MIN, MARGIN_LAT_MAX);
    t1_load(1'b0);
    test_target1(width, height, slices, jobs);
  endtask

  // ---------------------------------------------------------------------------
  // writeback contexts kept busy with jobs

  int load_submitted[BE_COUNT];
  int load_weight[BE_COUNT];

  // Queue one more writeback job of a best-effort context.
  function automatic void load_submit(input int index, input bit [1:0] eyes);
    int ctx = BE_FIRST + index;
    eye_e eye = (eyes == 2'b11) ? eye_e'(load_submitted[index] % 2) : (eyes[1] ? RIGHT : LEFT);
    job_submit(ctx, .kind(WRITEBACK), .dst(wb_dst(ctx, eye)), .scale(FULL), .eye(eye), .fmt(RGBA8),
               .tag(load_submitted[index] & 16'hFFFF));
    load_submitted[index]++;
  endfunction

  // Open contexts 4 to 6 at weights 1, 2 and 4 with a job watchdog and a few
  // jobs queued each.
  function automatic void load_be_open(input bit [1:0] eyes);
    for (int i = 0; i < BE_COUNT; i++) begin
      int ctx = BE_FIRST + i;
      load_weight[i] = be_weight(i);
      load_submitted[i] = 0;
      ctx_open(ctx, .weight(load_weight[i]), .ways(be_ways), .sid(be_sid(i)), .prot(NONSECURE),
               .best_effort(1'b1), .out_cap(be_read_caps), .mshr_cap(be_caps),
               .watchdog_us(LOAD_JOB_WATCHDOG_US));
      env.ring_setup(ctx, RING_AREA + longint'(ctx) * 40'h1_0000, 6);
      for (int j = 0; j < LOAD_PENDING; j++) begin
        load_submit(i, eyes);
      end
    end
  endfunction

  // Keep LOAD_PENDING jobs queued on every context, and fail on a halt.
  task automatic load_top_up(input bit [1:0] eyes);
    logic [31:0] cons;
    logic [31:0] status;
    for (int i = 0; i < BE_COUNT; i++) begin
      int ctx = BE_FIRST + i;
      int done;
      reg_read(env.caddr(ctx, C_RING_CONS), cons);
      reg_read(env.caddr(ctx, C_STATUS), status);
      if (status[CSTAT_HALTED]) begin
        env.target_miss("be_halt", $sformatf("writeback ctx %0d halted while its jobs ran", ctx));
      end
      done = int'(cons[15:0]);
      while (load_submitted[i] - done < LOAD_PENDING) begin
        load_submit(i, eyes);
      end
    end
  endtask

  // Run for a number of cycles with the rings kept full, and count the write
  // bursts of each context.
  task automatic load_window(input int cycles, input bit [1:0] eyes,
                             output longint unsigned bursts[BE_COUNT]);
    longint unsigned start_bursts[BE_COUNT];
    longint unsigned end_bursts[BE_COUNT];
    longint unsigned start = cycle;
    be_bursts(start_bursts);
    while (cycle - start < cycles) begin
      wait_cycles(LOAD_STEP);
      load_top_up(eyes);
    end
    be_bursts(end_bursts);
    for (int i = 0; i < BE_COUNT; i++) begin
      bursts[i] = end_bursts[i] - start_bursts[i];
    end
    note($sformatf("window of %0d cycles: write bursts %0d %0d %0d", cycle - start, bursts[0],
                   bursts[1], bursts[2]));
  endtask

  // Stop queueing and wait for every job to complete. The wait ends early at
  // the first halt, which fails the run anyway.
  task automatic load_drain();
    logic [31:0] cons;
    logic [31:0] status;
    logic [31:0] code;
    bit done = 1'b0;
    longint unsigned start = cycle;
    longint unsigned waited;
    note($sformatf("waiting for jobs %0d, %0d and %0d of ctx 4 to 6 to complete", load_submitted[0],
                   load_submitted[1], load_submitted[2]));
    while (!done && cycle - start < LOAD_DRAIN_CYCLES) begin
      wait_cycles(LOAD_STEP);
      done = 1'b1;
      for (int i = 0; i < BE_COUNT; i++) begin
        reg_read(env.caddr(BE_FIRST + i, C_RING_CONS), cons);
        reg_read(env.caddr(BE_FIRST + i, C_STATUS), status);
        if (status[CSTAT_HALTED]) begin
          done = 1'b1;
          break;
        end
        if (int'(cons[15:0]) != (load_submitted[i] & 16'hFFFF)) begin
          done = 1'b0;
        end
      end
    end
    waited = cycle - start;
    for (int i = 0; i < BE_COUNT; i++) begin
      int ctx = BE_FIRST + i;
      reg_read(env.caddr(ctx, C_RING_CONS), cons);
      reg_read(env.caddr(ctx, C_STATUS), status);
      reg_read(env.caddr(ctx, C_FAULT_CODE), code);
      env.checks_done++;
      $display("ctx %0d: %0d of %0d jobs complete, C_STATUS 0x%0h, C_FAULT_CODE 0x%0h, %0d cycles after the last job was queued",
               ctx, cons[15:0], load_submitted[i], status, code, cycle - start);
      if (status[CSTAT_HALTED] || code[3:0] != 4'h0) begin
        env.target_miss("be_halt", $sformatf("writeback ctx %0d faulted with code %0d", ctx, code[3:0]));
      end else if (int'(cons[15:0]) != (load_submitted[i] & 16'hFFFF)) begin
        env.target_miss("be_complete", $sformatf("writeback ctx %0d completed %0d of %0d jobs in %0d cycles (limit %0d)",
                                 ctx, cons[15:0], load_submitted[i], waited,
                                 LOAD_DRAIN_CYCLES));
      end
    end
  endtask

  // Compare the last frame of each eye with the model and print the fill
  // beats since the cold frame. Underrun fill, and passes released below the
  // lead floor in their context's fill colour, are counted but not failed,
  // because these runs bound only the shares and the jobs.
  task automatic load_display_check(input int fill_start);
    for (int e = 0; e < 2; e++) begin
      row_check_t result = '{default: 0};
      int frame = frames_of(e) - 1;
      compare_rows(e, frame, env.active_cfg[e], env.active_cfg[e], 1'b0, 0,
                   env.active_cfg[e].height, result);
      report_rows($sformatf("eye %0d frame %0d against the model", e, frame), result, 1'b1);
    end
    $display("underrun beats of both outputs after the cold frame: %0d (no bound stated)",
             sink0.underrun_beats + sink1.underrun_beats - fill_start);
  endtask

  // ---------------------------------------------------------------------------
  // shares with the written eye in mesh mode

  // Write a barrel mesh whose red and blue channels sit far from green, so
  // the three channels of a quad sample disjoint texel areas.
  function automatic void load_spread_mesh(input longint unsigned base, input int width,
                                           input int height);
    real dx[3] = '{-LOAD_SPREAD_X, 0.0, LOAD_SPREAD_X};
    real dy[3] = '{LOAD_SPREAD_Y, 0.0, -LOAD_SPREAD_Y};
    real cx = width / 2.0;
    real cy = height / 2.0;
    for (int j = 0; j <= height / 16; j++) begin
      for (int i = 0; i <= width / 16; i++) begin
        real ox = 16.0 * i - cx;
        real oy = 16.0 * j - cy;
        real radial = 1.0 + 0.12 * (ox * ox + oy * oy) / (cx * cx);
        longint unsigned addr = base + (longint'(j) * (width / 16 + 1) + i) * 32;
        for (int c = 0; c < 3; c++) begin
          slr_tb_mem_pkg::write32(addr + 8 * c, mesh_coordinate(cx + ox * radial + dx[c]));
          slr_tb_mem_pkg::write32(addr + 8 * c + 4, mesh_coordinate(cy + oy * radial + dy[c]));
        end
        slr_tb_mem_pkg::write32(addr + 24, 32'h0);
        slr_tb_mem_pkg::write32(addr + 28, 32'h0);
      end
    end
    note($sformatf("spread mesh at 0x%010h: %0dx%0d vertices, red at (%0.0f, %0.0f) and blue at (%0.0f, %0.0f) from green",
                   base, width / 16 + 1, height / 16 + 1, -LOAD_SPREAD_X, LOAD_SPREAD_Y,
                   LOAD_SPREAD_X, -LOAD_SPREAD_Y));
  endfunction

  // Display both eyes of 128 x 128 pixels from context 0. With mesh_on, eye
  // 0's base layer is in mesh mode under the spread mesh and minified 1.5
  // times, and context 1 places a homography quad layer over its middle half.
  task automatic load_display_setup(input bit mesh_on);
    hmat_t h;
    panel_setup(BE_PANEL, BE_PANEL);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 80, 40));
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    if (!mesh_on) begin
      env.fill_texture(RGBA8, BASE_TEX, 640, 160, 160, 0);
      for (int e = 0; e < 2; e++) begin
        layer_bind(0, .eye(eye_e'(e)), .layer(0), .fmt(RGBA8), .base(BASE_TEX), .pitch(640),
                   .w(160), .h(160));
        make_homography(h, e == 0 ? 5.0 : -5.0, 1.0, 64.0, 64.0, 80.0, 80.0);
        pose_write(.eye(eye_e'(e)), .h(h));
      end
      return;
    end

    env.fill_texture(RGBA8, LOAD_TEX, LOAD_TEX_PITCH, LOAD_TEX_SIZE, LOAD_TEX_SIZE, 0);
    env.fill_texture(RGBA8, LOAD_QUAD_TEX, LOAD_QUAD_PITCH, LOAD_QUAD_SIZE, LOAD_QUAD_SIZE, 1);
    load_spread_mesh(LOAD_MESH, BE_PANEL, BE_PANEL);
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(LOAD_TEX), .pitch(LOAD_TEX_PITCH),
               .w(LOAD_TEX_SIZE), .h(LOAD_TEX_SIZE), .mesh(LOAD_MESH), .warp(MESH),
               .border(32'hFF10_2030));
    make_homography(h, 5.0, LOAD_MESH_STEP, 64.0, 64.0, LOAD_TEX_SIZE / 2.0, LOAD_TEX_SIZE / 2.0);
    pose_write(.eye(LEFT), .h(h));
    layer_bind(0, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(LOAD_TEX), .pitch(LOAD_TEX_PITCH),
               .w(LOAD_TEX_SIZE), .h(LOAD_TEX_SIZE));
    make_homography(h, -5.0, 1.0, 64.0, 64.0, LOAD_TEX_SIZE / 2.0, LOAD_TEX_SIZE / 2.0);
    pose_write(.eye(RIGHT), .h(h));
    ctx_open(1, .weight(1), .ways(8'b0011_0000), .sid(8'h51), .prot(NONSECURE));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(LOAD_QUAD_TEX),
               .pitch(LOAD_QUAD_PITCH), .w(LOAD_QUAD_SIZE), .h(LOAD_QUAD_SIZE),
               .border(32'h0000_0000));
    make_homography(h, 10.0, 1.0, 64.0, 64.0, LOAD_QUAD_SIZE / 2.0, LOAD_QUAD_SIZE / 2.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(BE_PANEL / 4), .y0(BE_PANEL / 4),
               .x1(3 * BE_PANEL / 4), .y1(3 * BE_PANEL / 4));
  endtask

  task automatic test_be_shares_mesh();
    longint unsigned bursts[BE_COUNT];
    int fill_start;
    watchdog_cycles = 4_000_000;
    load_display_setup(1'b1);
    load_be_open(2'b01);
    sink_timing_hz(120);

    // cold frame, then the window
    run_frames(1);
    fill_start = sink0.underrun_beats + sink1.underrun_beats;
    sid_count_on = 1'b1;
    be_limit_clear();
    be_limit_on = 1'b1;
    load_window(LOAD_WINDOW, 2'b01, bursts);
    be_limit_on = 1'b0;
    sid_count_on = 1'b0;
    be_limit_report("mesh writeback");
    note($sformatf("read bytes in the window: ctx 4 %0d, ctx 5 %0d, ctx 6 %0d",
                   ar_bytes_of_sid[be_sid(0)], ar_bytes_of_sid[be_sid(1)],
                   ar_bytes_of_sid[be_sid(2)]));
    be_shares_at($sformatf("mesh writeback shares over %0d cycles", LOAD_WINDOW), bursts,
                load_weight);
    load_drain();
    load_display_check(fill_start);
  endtask

  // ---------------------------------------------------------------------------
  // weight lowered in the middle of a tile

  localparam int DROP_INDEX = 2;
  localparam int DROP_WEIGHT = 1;

  task automatic test_be_weight_drop();
    longint unsigned earlier[BE_COUNT];
    longint unsigned later[BE_COUNT];
    longint unsigned bursts;
    longint unsigned change;
    int fill_start;
    watchdog_cycles = 4_000_000;
    load_display_setup(1'b0);
    load_be_open(2'b11);
    sink_timing_hz(120);

    // cold frame, then the window at the first weights
    run_frames(1);
    fill_start = sink0.underrun_beats + sink1.underrun_beats;
    load_window(LOAD_HALF_WINDOW, 2'b11, earlier);
    be_shares_at($sformatf("shares before the change over %0d cycles", LOAD_HALF_WINDOW), earlier,
                load_weight);

    // Lower the weight once ctx 6 has written half of a tile's 16 rows.
    apb_flush();
    do begin
      @(posedge clk);
      bursts = mem.writes_of_user[be_sid(DROP_INDEX)];
    end while (bursts % 16 != 8);
    env.reg_write(env.caddr(BE_FIRST + DROP_INDEX, C_POLICY),
                  {15'h0, 1'b1, be_ways, 8'(DROP_WEIGHT)});
    apb_flush();
    change = cycle;
    note($sformatf("ctx %0d weight %0d to %0d at cycle %0d, after %0d of its write bursts",
                   BE_FIRST + DROP_INDEX, load_weight[DROP_INDEX], DROP_WEIGHT, change, bursts));
    load_weight[DROP_INDEX] = DROP_WEIGHT;

    // settle, then the window at the new weights
    load_window(LOAD_SETTLE, 2'b11, later);
    load_window(LOAD_HALF_WINDOW, 2'b11, later);
    be_shares_at($sformatf("shares after the change over %0d cycles", LOAD_HALF_WINDOW), later,
                load_weight);
    load_drain();
    load_display_check(fill_start);
  endtask

  // ---------------------------------------------------------------------------
  // dispatch

  task automatic run_load_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_target1_margin": test_target1_margin();
      "top_be_shares_mesh": test_be_shares_mesh();
      "top_be_weight_drop": test_be_weight_drop();
      default: found = 1'b0;
    endcase
  endtask
