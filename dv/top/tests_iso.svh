// Isolation, fault and reset tests

  // ---------------------------------------------------------------------------
  // port monitors of these tests

  typedef struct {
    longint unsigned issued;
    int              user;
  } iso_read_t;

  // reads in flight per ID, and the two streams whose interleaving is followed
  iso_read_t       iso_reads[16][$];
  int              iso_pair_sid[2] = '{-1, -1};
  longint unsigned iso_done_issue[2] = '{0, 0};
  longint unsigned iso_first_issue[2] = '{0, 0};
  longint unsigned iso_first_request[2] = '{0, 0};
  bit              iso_seen_request[2] = '{1'b0, 1'b0};
  bit              iso_seen_issue[2] = '{1'b0, 1'b0};
  int unsigned     iso_issued_of[2] = '{0, 0};
  int unsigned     iso_cross_reorders = 0;
  longint unsigned iso_last_done[2] = '{0, 0};

  // display lines: frame, line, start cycle and fill beats of each line
  bit              iso_track_lines = 1'b0;
  int              iso_line_frame[2][$];
  int              iso_line_index[2][$];
  longint unsigned iso_line_start[2][$];
  int              iso_line_fills[2][$];
  int              iso_beat[2] = '{0, 0};
  int              iso_line_no[2] = '{0, 0};
  int              iso_cur_frame[2] = '{0, 0};

  // interrupt edges and reset behaviour
  logic [7:0]      iso_ctx_irq_d = '0;
  longint unsigned iso_irq_rise[8];
  bit              iso_irq_seen[8] = '{default: 1'b0};
  int unsigned     iso_rvalid_in_reset = 0;
  int unsigned     iso_bvalid_in_reset = 0;
  int unsigned     iso_irq_in_reset = 0;

  always @(posedge clk) begin
    iso_read_t r;
    int last;
    if (rst_n && mem_rst_n) begin
      for (int k = 0; k < 2; k++) begin
        if (arvalid && int'(aruser) == iso_pair_sid[k] && !iso_seen_request[k]) begin
          iso_seen_request[k] = 1'b1;
          iso_first_request[k] = cycle;
        end
      end
      if (arvalid && arready) begin
        r.issued = cycle;
        r.user = int'(aruser);
        iso_reads[arid].push_back(r);
        for (int k = 0; k < 2; k++) begin
          if (r.user == iso_pair_sid[k]) begin
            iso_issued_of[k]++;
            if (!iso_seen_issue[k]) begin
              iso_seen_issue[k] = 1'b1;
              iso_first_issue[k] = cycle;
            end
          end
        end
      end
      if (rvalid && rready && rlast && iso_reads[rid].size() != 0) begin
        r = iso_reads[rid].pop_front();
        for (int k = 0; k < 2; k++) begin
          if (r.user == iso_pair_sid[k]) begin
            iso_last_done[k] = cycle;
            if (iso_done_issue[1-k] > r.issued) begin
              iso_cross_reorders++;
            end
            if (r.issued > iso_done_issue[k]) begin
              iso_done_issue[k] = r.issued;
            end
          end
        end
      end
    end

    for (int e = 0; e < 2; e++) begin
      if (rst_n && iso_track_lines && disp_tvalid[e] && disp_tready[e]) begin
        if (disp_tuser[e]) begin
          iso_cur_frame[e] = frames_of(e);
          iso_line_no[e] = 0;
          iso_beat[e] = 0;
        end
        if (iso_beat[e] == 0) begin
          iso_line_frame[e].push_back(iso_cur_frame[e]);
          iso_line_index[e].push_back(iso_line_no[e]);
          iso_line_start[e].push_back(cycle);
          iso_line_fills[e].push_back(0);
        end
        if (disp_tdata[e][29:0] == env.underrun_color[29:0] &&
            disp_tdata[e][59:30] == env.underrun_color[29:0] &&
            iso_line_fills[e].size() != 0) begin
          last = iso_line_fills[e].size() - 1;
          iso_line_fills[e][last] = iso_line_fills[e][last] + 1;
        end
        iso_beat[e]++;
        if (disp_tlast[e]) begin
          iso_beat[e] = 0;
          iso_line_no[e]++;
        end
      end
    end

    iso_ctx_irq_d <= ctx_irq;
    for (int c = 0; c < 8; c++) begin
      if (rst_n && ctx_irq[c] && !iso_ctx_irq_d[c] && !iso_irq_seen[c]) begin
        iso_irq_seen[c] = 1'b1;
        iso_irq_rise[c] = cycle;
      end
    end

    if (!rst_n) begin
      if (rvalid) begin
        iso_rvalid_in_reset++;
      end
      if (bvalid) begin
        iso_bvalid_in_reset++;
      end
      if (reset_edges > 0 && (|ctx_irq || irq)) begin
        iso_irq_in_reset++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // helpers

  localparam int ISO_SINK_ACTIVE = 2;
  localparam int ISO_SINK_HBLANK = 3;

  function automatic bit iso_mid_frame(input int eye);
    int state = (eye == 0) ? int'(sink0.state) : int'(sink1.state);
    return state == ISO_SINK_ACTIVE || state == ISO_SINK_HBLANK;
  endfunction
  localparam longint unsigned ISO_TEX_A = 40'h82_0000_0000;
  localparam longint unsigned ISO_TEX_B = 40'h82_1000_0000;
  localparam longint unsigned ISO_RING = 40'h88_0000_0000;

  task automatic iso_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    env.checks_done++;
    if ((data & mask) !== (expected & mask)) begin
      env.check_fail($sformatf("%s reads 0x%08h, expected 0x%08h under mask 0x%08h", what, data,
                               expected, mask));
    end
  endtask

  task automatic iso_expect_irq(input logic [7:0] expected, input string what);
    apb_flush();
    @(negedge clk);
    env.checks_done++;
    if (ctx_irq !== expected) begin
      env.check_fail($sformatf("%s: o_ctx_irq %08b, expected %08b", what, ctx_irq, expected));
    end
  endtask

  task automatic iso_wait_irq(input int ctx, input int limit, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < limit; n++) begin
      @(negedge clk);
      if (ctx_irq[ctx]) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  task automatic iso_wait_frames(input int eye, input int count);
    while (frames_of(eye) < count) begin
      @(posedge clk);
    end
  endtask

  // Run until every enabled output has sent n more frames, or fail once no
  // frame has completed for a number of cycles.
  task automatic iso_run_frames(input int n, input int limit, output bit done);
    int start[2];
    int last[2];
    longint unsigned progress = cycle;
    start[0] = frames_of(0);
    start[1] = frames_of(1);
    last = start;
    done = 1'b0;
    while (!done && cycle < progress + limit) begin
      @(posedge clk);
      done = 1'b1;
      for (int e = 0; e < 2; e++) begin
        if (frames_of(e) != last[e]) begin
          last[e] = frames_of(e);
          progress = cycle;
        end
        if (env.eyes_on[e] && frames_of(e) < start[e] + n) begin
          done = 1'b0;
        end
      end
    end
    if (!done) begin
      env.check_fail($sformatf("no frame completed for %0d cycles, frames %0d and %0d", limit,
                               frames_of(0), frames_of(1)));
    end
  endtask

  // Poll a context's consumer index until it reaches a value.
  task automatic iso_wait_job(input int ctx, input int index, input int limit, output bit done);
    logic [31:0] data;
    longint unsigned start = cycle;
    done = 1'b0;
    while (!done && cycle < start + limit) begin
      reg_read(env.caddr(ctx, C_RING_CONS), data);
      done = (data[15:0] == 16'(index));
      if (!done) begin
        wait_cycles(200);
      end
    end
  endtask

  // Wait until the binding commit of a context is taken.
  task automatic iso_wait_commit(input int ctx, input eye_e eye, input int limit,
                                 output longint unsigned taken);
    logic [31:0] data;
    longint unsigned start = cycle;
    do begin
      reg_read(env.caddr(ctx, C_BIND_COMMIT), data);
    end while (data[eye] && cycle < start + limit);
    taken = cycle;
    if (data[eye]) begin
      env.check_fail($sformatf("binding commit of ctx %0d eye %0d still pending after %0d cycles",
                               ctx, eye, limit));
    end
  endtask

  function automatic ref_layer_t iso_cleared(input ref_layer_t layer);
    ref_layer_t cleared = layer;
    cleared.enable = 1'b0;
    cleared.fmt = 0;
    cleared.mesh_mode = 1'b0;
    cleared.protect = 1'b0;
    cleared.base = 0;
    cleared.chroma_base = 0;
    cleared.mesh_base = 0;
    cleared.pitch = 0;
    cleared.width = 0;
    cleared.height = 0;
    cleared.border = 0;
    return cleared;
  endfunction

  // Write one slot of the owner table. A change clears the slot's shadow and
  // active binding in the mirror, as the engine does.
  function automatic void iso_set_owner(input int slot, input bit valid, input int ctx);
    int eye = slot / 4;
    int layer = slot % 4;
    int unsigned field = (32'(valid) << 3) | 32'(ctx & 7);
    int unsigned previous = (env.slot_owner_reg >> (4 * slot)) & 32'hF;
    env.slot_owner_reg &= ~(32'hF << (4 * slot));
    env.slot_owner_reg |= field << (4 * slot);
    env.reg_write(env.gaddr(G_SLOT_OWNER), env.slot_owner_reg);
    if (field != previous) begin
      env.shadow_cfg[eye].layer[layer] = iso_cleared(env.shadow_cfg[eye].layer[layer]);
      env.active_cfg[eye].layer[layer] = iso_cleared(env.active_cfg[eye].layer[layer]);
    end
    env.shadow_cfg[eye].layer[layer].owner_valid = valid;
    env.shadow_cfg[eye].layer[layer].owner_ctx = ctx;
    env.active_cfg[eye].layer[layer].owner_valid = valid;
    env.active_cfg[eye].layer[layer].owner_ctx = ctx;
    note($sformatf("SLOT_OWNER slot %0d -> valid %0d ctx %0d%s", slot, valid, ctx,
                   field != previous ? ", cleared" : ""));
  endfunction

  // Request a binding commit from one context page. Only that context's own
  // slots of the eye move to the active copy in the mirror.
  function automatic void iso_commit(input int ctx, input eye_e eye);
    env.reg_write(env.caddr(ctx, C_BIND_COMMIT), 32'h1 << eye);
    for (int l = 0; l < 4; l++) begin
      if (env.shadow_cfg[eye].layer[l].owner_valid && env.shadow_cfg[eye].layer[l].owner_ctx == ctx)
          begin
        ref_layer_t active = env.active_cfg[eye].layer[l];
        env.active_cfg[eye].layer[l] = env.shadow_cfg[eye].layer[l];
        env.active_cfg[eye].layer[l].h = active.h;
        env.active_cfg[eye].layer[l].x0 = active.x0;
        env.active_cfg[eye].layer[l].y0 = active.y0;
        env.active_cfg[eye].layer[l].x1 = active.x1;
        env.active_cfg[eye].layer[l].y1 = active.y1;
      end
    end
  endfunction

  // Compare a held frame quietly; 0 means every pixel that is not underrun
  // fill equals the model, -1 that the frame is not held.
  int unsigned iso_filled_frames = 0;

  function automatic int iso_match(input int eye, input int frame, input int unsigned exp_pix[],
                                   input bit exp_prot[]);
    int unsigned seen[];
    int result;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got) begin
      return -1;
    end
    result = env.compare_frame(eye, frame, seen, exp_pix, exp_prot, TOL, 0, -1, 1'b1, 1'b1);
    if (result == -2) begin
      iso_filled_frames++;
      return 0;
    end
    return result;
  endfunction

  // Compare a frame in which underrun fill is expected: fill beats are
  // skipped and every other pixel must equal the model.
  function automatic void iso_check_filled(input int eye, input int frame,
                                           input int unsigned exp_pix[], input bit exp_prot[],
                                           input int row_lo = 0, input int row_hi = -1);
    int unsigned seen[];
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got) begin
      env.check_fail($sformatf("eye %0d frame %0d is not held by the sink", eye, frame));
      return;
    end
    void'(env.compare_frame(eye, frame, seen, exp_pix, exp_prot, TOL, row_lo, row_hi, 1'b0, 1'b1));
  endfunction

  // Count pixels of a held frame that differ from the expected frame and
  // equal another one.
  function automatic int iso_count_from(input int eye, input int frame,
                                        input int unsigned exp_pix[],
                                        input int unsigned other_pix[]);
    int unsigned seen[];
    int count = 0;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    if (!got || seen.size() != exp_pix.size() || seen.size() != other_pix.size()) begin
      return -1;
    end
    foreach (seen[i]) begin
      if (seen[i] != exp_pix[i] && seen[i] == other_pix[i]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void iso_clear_lines();
    for (int e = 0; e < 2; e++) begin
      iso_line_frame[e].delete();
      iso_line_index[e].delete();
      iso_line_start[e].delete();
      iso_line_fills[e].delete();
    end
  endfunction

  function automatic void iso_clear_reads();
    for (int i = 0; i < 16; i++) begin
      iso_reads[i].delete();
    end
  endfunction

  // Count reads of one stream still in flight that were issued at or before
  // a cycle.
  function automatic int iso_old_reads(input int sid, input longint unsigned limit);
    int count = 0;
    for (int i = 0; i < 16; i++) begin
      foreach (iso_reads[i][k]) begin
        if (iso_reads[i][k].user == sid && iso_reads[i][k].issued <= limit) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // address of the descriptor placed last in a context's ring
  function automatic longint unsigned iso_entry(input int ctx);
    return env.ring_base[ctx] + 64 * ((env.ring_prod[ctx] - 1) % (1 << env.ring_size_log2[ctx]));
  endfunction

  // A layer whose texture does not fit in its two ways, so every frame reads
  // it again and a stall of its reads stalls the display.
  task automatic iso_thrash_setup(input int hblank, input int vblank);
    hmat_t h;
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.fill_texture(RGBA8, ISO_TEX_A, 512, 128, 128, 0);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h70), .prot(NONSECURE), .out_cap(255),
             .mshr_cap(255));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(ISO_TEX_A), .pitch(512), .w(128),
               .h(128));
    make_homography(h, 3.0, 2.0, 32.0, 32.0, 64.0, 64.0);
    pose_write(.eye(LEFT), .h(h));
    mem.set_latency(40, 80);
    sink_timing(173, hblank, vblank);
  endtask

  // Hold every read of the thrashing texture from the given sink line of the
  // current frame for a number of cycles.
  task automatic iso_stall_reads(input int line, input int cycles, output longint unsigned released);
    while (!(sink0.line >= line && int'(sink0.state) == ISO_SINK_ACTIVE)) begin
      @(posedge clk);
    end
    note($sformatf("holding texture reads at line %0d for %0d cycles", sink0.line, cycles));
    slr_tb_mem_pkg::add_hold_range(ISO_TEX_A, ISO_TEX_A + 512 * 129 - 1);
    wait_cycles(cycles);
    slr_tb_mem_pkg::release_holds();
    released = cycle;
    note($sformatf("released %0d held reads", mem.outstanding_reads()));
  endtask

  // A 32-line panel at the 120 Hz pixel rate has lines of 88 cycles and two
  // lines of vertical blanking, which leaves the scheduler less lead than a
  // memory latency, so the small-panel tests use longer blanking.
  task automatic iso_small_timing();
    sink_timing(173, 150, 1000);
  endtask

  // ---------------------------------------------------------------------------
  // binding ownership

  localparam longint unsigned OWN_TEX0 = 40'h83_0000_0000;
  localparam longint unsigned OWN_TEX1 = 40'h83_1000_0000;
  localparam longint unsigned OWN_TEX1B = 40'h83_2000_0000;
  localparam longint unsigned OWN_TEX2 = 40'h83_3000_0000;
  localparam longint unsigned OWN_TEX2B = 40'h83_4000_0000;

  task automatic iso_check_eye0(input string what);
    int unsigned exp_pix[];
    bit exp_prot[];
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    note($sformatf("check: %s", what));
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
  endtask

  task automatic test_iso_owner();
    hmat_t h;
    logic [31:0] data;
    longint unsigned taken;
    int tex1_range;
    int tex1_reads;
    watchdog_cycles = 400_000;

    panel_setup(32, 32);
    iso_small_timing();
    env.bg_color(LEFT, pix_word(200, 100, 50));
    env.fill_texture(RGBA8, OWN_TEX0, 256, 48, 48, 0);
    env.fill_texture(RGBA8, OWN_TEX1, 256, 40, 40, 1);
    env.fill_texture(RGBA8, OWN_TEX1B, 256, 40, 40, 0);
    env.fill_texture(RGBA8, OWN_TEX2, 256, 40, 40, 3);
    env.fill_texture(RGB10A2, OWN_TEX2B, 256, 40, 40, 1);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h50), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h51), .prot(NONSECURE));
    ctx_open(2, .ways(8'b0011_0000), .sid(8'h52), .prot(NONSECURE));
    ctx_open(3, .ways(8'b1100_0000), .sid(8'h53), .prot(NONSECURE));

    // three contexts, one slot each
    layer_bind(0, .eye(LEFT), .layer(0), .base(OWN_TEX0), .pitch(256), .w(48), .h(48),
               .commit(1'b0));
    iso_commit(0, LEFT);
    layer_bind(1, .eye(LEFT), .layer(1), .base(OWN_TEX1), .pitch(256), .w(40), .h(40),
               .border(32'h4020_1008), .commit(1'b0));
    iso_commit(1, LEFT);
    layer_bind(2, .eye(LEFT), .layer(2), .base(OWN_TEX2), .pitch(256), .w(40), .h(40),
               .border(32'h0000_0000), .commit(1'b0));
    iso_commit(2, LEFT);
    make_homography(h, 4.0, 1.2, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -7.0, 1.0, 16.0, 16.0, 20.0, 20.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(2), .y0(4), .x1(22), .y1(28));
    make_homography(h, 12.0, 0.8, 20.0, 12.0, 18.0, 22.0);
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(12), .y0(0), .x1(32), .y1(20));
    run_frames(2);
    iso_check_eye0("three owners");

    // Another context's page cannot reach a slot it does not own.
    note("binding blocks through a page that does not own the slot");
    for (int c = 2; c <= 3; c++) begin
      reg_read(env.bind_addr(c, 1, B_BASE_LO), data, APB_PRIV_SECURE, 1'b1);
      env.reg_write(env.bind_addr(c, 1, B_BASE_LO), OWN_TEX2[31:0], APB_PRIV_SECURE, 1'b1);
      env.reg_write(env.bind_addr(c, 1, B_CTRL), 32'h1, APB_PRIV_NONSECURE, 1'b1);
    end
    iso_expect(env.bind_addr(1, 1, B_BASE_LO), OWN_TEX1[31:0], 32'hFFFF_FFC0,
               "slot 1 B_BASE_LO after refused writes");

    // A commit from ctx 2 takes only its own slot, and ctx 3 owns none.
    note("commit scope");
    layer_bind(1, .eye(LEFT), .layer(1), .base(OWN_TEX1B), .pitch(256), .w(40), .h(40),
               .border(32'h4020_1008), .commit(1'b0));
    layer_bind(2, .eye(LEFT), .layer(2), .base(OWN_TEX2), .pitch(256), .w(40), .h(40),
               .border(32'hFF80_40C0), .commit(1'b0));
    iso_commit(2, LEFT);
    env.reg_write(env.caddr(3, C_BIND_COMMIT), 32'h1);
    iso_expect(env.caddr(3, C_BIND_COMMIT), 32'h0, 32'h3, "ctx 3 C_BIND_COMMIT (owns no slot)");
    iso_wait_commit(2, LEFT, 20_000, taken);
    iso_expect(env.caddr(1, C_BIND_COMMIT), 32'h0, 32'h3, "ctx 1 C_BIND_COMMIT (nothing requested)");
    run_frames(2);
    iso_check_eye0("ctx 2 committed, ctx 1 still on its old binding");
    iso_commit(1, LEFT);
    iso_wait_commit(1, LEFT, 20_000, taken);
    run_frames(2);
    iso_check_eye0("ctx 1 committed its new binding");

    // Hand slot 1 to ctx 2 while ctx 1 has a commit pending. The slot is
    // cleared, the pending commit dropped, and the new owner reads reset values.
    note("slot 1 changes owner");
    layer_bind(1, .eye(LEFT), .layer(1), .base(OWN_TEX1), .pitch(256), .w(40), .h(40),
               .border(32'h1122_3344), .commit(1'b0));
    env.reg_write(env.caddr(1, C_BIND_COMMIT), 32'h1);
    iso_set_owner(1, 1'b1, 2);
    iso_expect(env.bind_addr(2, 1, B_CTRL), 32'h0, 32'hFFFF_FFFF, "new owner B_CTRL");
    iso_expect(env.bind_addr(2, 1, B_BASE_LO), 32'h0, 32'hFFFF_FFFF, "new owner B_BASE_LO");
    iso_expect(env.bind_addr(2, 1, B_BASE_HI), 32'h0, 32'hFFFF_FFFF, "new owner B_BASE_HI");
    iso_expect(env.bind_addr(2, 1, B_PITCH), 32'h0, 32'hFFFF_FFFF, "new owner B_PITCH");
    iso_expect(env.bind_addr(2, 1, B_SIZE), 32'h0, 32'hFFFF_FFFF, "new owner B_SIZE");
    iso_expect(env.bind_addr(2, 1, B_BORDER), 32'h0, 32'hFFFF_FFFF, "new owner B_BORDER");
    reg_read(env.bind_addr(1, 1, B_BASE_LO), data, APB_PRIV_SECURE, 1'b1);
    iso_expect(env.caddr(1, C_BIND_COMMIT), 32'h0, 32'h3, "ctx 1 C_BIND_COMMIT after losing slot 1");

    // A commit of the new owner must not bring back the old owner's binding.
    iso_commit(2, LEFT);
    iso_wait_commit(2, LEFT, 20_000, taken);
    run_frames(1);
    tex1_range = env.find_range(env.rd_ranges, OWN_TEX1, OWN_TEX1);
    tex1_reads = env.rd_ranges[tex1_range].reads;
    run_frames(2);
    iso_check_eye0("slot 1 cleared and disabled under its new owner");
    env.checks_done++;
    if (env.rd_ranges[tex1_range].reads != tex1_reads) begin
      env.check_fail($sformatf("%0d reads of the old owner's texture after the owner change",
                               env.rd_ranges[tex1_range].reads - tex1_reads));
    end

    // the new owner binds its own buffer
    note("new owner binds slot 1");
    layer_bind(2, .eye(LEFT), .layer(1), .fmt(RGB10A2), .base(OWN_TEX2B), .pitch(256), .w(40),
               .h(40), .border(32'h0808_0808), .commit(1'b0));
    iso_commit(2, LEFT);
    iso_wait_commit(2, LEFT, 20_000, taken);
    run_frames(2);
    iso_check_eye0("slot 1 bound by ctx 2");

    // Rewriting the table with slot 1 unchanged keeps the binding.
    note("owner table rewritten without a change");
    iso_set_owner(1, 1'b1, 2);
    run_frames(2);
    iso_check_eye0("slot 1 kept after a rewrite of the same owner");

    // a slot made invalid covers nothing
    note("slot 2 made invalid");
    iso_set_owner(2, 1'b0, 2);
    reg_read(env.bind_addr(2, 2, B_CTRL), data, APB_PRIV_SECURE, 1'b1);
    run_frames(2);
    iso_check_eye0("slot 2 invalid");
  endtask

  // ---------------------------------------------------------------------------
  // surface keys

  task automatic test_iso_surface_keys();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned pix_a[];
    int unsigned pix_b[];
    bit prot_a[];
    bit prot_b[];
    longint unsigned taken;
    int differ = 0;
    int early = 0;
    int max_warm = 0;
    int f0;
    localparam int REBINDS = 40;
    watchdog_cycles = 1_500_000;

    panel_setup(32, 32);
    iso_small_timing();
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, ISO_TEX_A, 256, 48, 48, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, 256, 48, 48, 0);
    for (int j = 0; j < 48; j++) begin
      for (int i = 0; i < 48; i++) begin
        if (slr_tb_mem_pkg::read32(ISO_TEX_A + j * 256 + 4 * i) !=
            slr_tb_mem_pkg::read32(ISO_TEX_B + j * 256 + 4 * i)) begin
          differ++;
        end
      end
    end
    note($sformatf("buffers differ at %0d of 2304 texels", differ));
    if (differ < 2000) begin
      env.check_fail("the two buffers are too alike to tell apart");
    end

    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48));
    make_homography(h, 6.0, 1.1, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h));

    // expected frames of both buffers
    cfg = env.active_cfg[0];
    env.render(0, cfg, pix_a, prot_a);
    cfg.layer[0].base = ISO_TEX_B;
    env.render(0, cfg, pix_b, prot_b);
    run_frames(2);
    env.checks_done++;
    if (iso_match(0, frames_of(0) - 1, pix_a, prot_a) != 0) begin
      env.check_fail("frame before the rebinds differs from buffer A");
    end

    // Rebind alternately. The frame in progress when the commit is taken may
    // show either buffer, and the next one must show the new buffer.
    for (int n = 0; n < REBINDS; n++) begin
      bit to_b = (n % 2 == 0);
      int old_match;
      int new_match;
      int unsigned old_pix[];
      int unsigned new_pix[];
      bit old_prot[];
      bit new_prot[];
      if (to_b) begin
        old_pix = pix_a;
        old_prot = prot_a;
        new_pix = pix_b;
        new_prot = prot_b;
      end else begin
        old_pix = pix_b;
        old_prot = prot_b;
        new_pix = pix_a;
        new_prot = prot_a;
      end
      layer_bind(0, .eye(LEFT), .layer(0), .base(to_b ? ISO_TEX_B : ISO_TEX_A), .pitch(256),
                 .w(48), .h(48), .commit(1'b0));
      iso_commit(0, LEFT);
      iso_wait_commit(0, LEFT, 40_000, taken);
      f0 = frames_of(0);
      iso_wait_frames(0, f0 + 2);
      old_match = iso_match(0, f0, old_pix, old_prot);
      new_match = iso_match(0, f0, new_pix, new_prot);
      env.checks_done++;
      if (new_match == 0) begin
        early++;
      end else if (old_match != 0) begin
        env.check_fail($sformatf("rebind %0d: frame %0d matches neither buffer (%0d and %0d pixels off)",
                                 n, f0, old_match, new_match));
      end
      new_match = iso_match(0, f0 + 1, new_pix, new_prot);
      if (new_match != 0) begin
        env.check_fail($sformatf("rebind %0d to buffer %s: frame %0d is %0d pixels off", n,
                                 to_b ? "B" : "A", f0 + 1, new_match));
        void'(compare_frame(0, f0 + 1, new_pix, new_prot, TOL));
      end
      if (n % 8 == 7) begin
        note($sformatf("%0d rebinds checked, %0d took effect in the frame in progress", n + 1,
                       early));
      end
    end

    // Rewrite the binding with the same values every frame. The key stays,
    // so the warm cache reads no more than in frames without a rewrite.
    note("same-value rewrites");
    for (int n = 0; n < 3; n++) begin
      int reads = int'(env.reads_seen);
      run_frames(1);
      reads = int'(env.reads_seen) - reads;
      note($sformatf("warm frame without a rewrite: %0d reads", reads));
      if (reads > max_warm) begin
        max_warm = reads;
      end
    end
    for (int n = 0; n < 6; n++) begin
      int reads = int'(env.reads_seen);
      layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48),
                 .commit(1'b0));
      iso_commit(0, LEFT);
      iso_wait_commit(0, LEFT, 40_000, taken);
      run_frames(1);
      reads = int'(env.reads_seen) - reads;
      note($sformatf("frame with a same-value rewrite: %0d reads", reads));
      env.checks_done++;
      if (reads > max_warm) begin
        env.check_fail($sformatf("a same-value rewrite cost %0d reads in a frame, warm frames read %0d at most",
                                 reads, max_warm));
      end
      if (compare_frame(0, frames_of(0) - 1, pix_a, prot_a, TOL) > 0) begin
        note($sformatf("%0d of the wrong pixels show buffer B, which the slot held before",
                       iso_count_from(0, frames_of(0) - 1, pix_a, pix_b)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // watchdog timeouts

  task automatic test_iso_watchdog();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned exp_pix[];
    int unsigned exp_right[];
    bit exp_prot[];
    bit exp_prot_right[];
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned fault_addr;
    longint unsigned delay;
    longint unsigned doorbell_cycle;
    longint unsigned job_irq_cycle;
    int reads_after_halt;
    bit running;
    bit seen;
    localparam int CPU = 100;
    localparam int WD_US = 6;
    localparam int WD_CYCLES = WD_US * CPU + 1;
    localparam bit [7:0] SID0 = 8'h20;
    localparam bit [7:0] SID1 = 8'h21;
    localparam bit [7:0] SID2 = 8'h22;
    localparam int unsigned FILL1 = 32'hFF10_80F0;
    watchdog_cycles = 400_000;

    panel_setup(32, 32);
    iso_small_timing();
    env.reg_write(env.gaddr(G_CYCLES_PER_US), CPU);
    env.bg_color(LEFT, pix_word(90, 10, 40));
    env.bg_color(RIGHT, pix_word(5, 500, 900));
    env.fill_texture(RGBA8, ISO_TEX_A, 256, 48, 48, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, 256, 40, 40, 1);
    slr_tb_mem_pkg::add_hold_range(ISO_TEX_B, ISO_TEX_B + 256 * 41 - 1);
    ctx_open(0, .ways(8'b0000_0011), .sid(SID0), .prot(NONSECURE), .watchdog_us(20));
    ctx_open(1, .ways(8'b0000_1100), .sid(SID1), .prot(NONSECURE), .fill(FILL1),
             .watchdog_us(WD_US));
    ctx_open(2, .ways(8'b0011_0000), .sid(SID2), .prot(NONSECURE), .best_effort(1'b1),
             .watchdog_us(WD_US));
    for (int c = 0; c < 3; c++) begin
      env.reg_write(env.caddr(c, C_IRQ_ENABLE), 32'h7);
    end
    mem.set_backpressure(0, 10, 10, 10, 10);
    iso_pair_sid[0] = SID0;
    iso_pair_sid[1] = SID1;

    // ctx 1's layer reads a range that never answers
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48));
    layer_bind(1, .eye(LEFT), .layer(1), .base(ISO_TEX_B), .pitch(256), .w(40), .h(40),
               .border(32'h0000_0000));
    make_homography(h, 5.0, 1.2, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -3.0, 1.0, 16.0, 16.0, 20.0, 20.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(6), .y0(10), .x1(26), .y1(26));
    env.ring_setup(2, ISO_RING, 1);

    // eye 1 shows its background, and ctx 2 captures it into a destination
    // whose write responses never come
    engine_start(2'b11);
    run_frames(1);
    slr_tb_mem_pkg::add_hold_range(WB_DST, WB_DST + 40'h10_0000 - 1);
    job_submit(2, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(RIGHT), .fmt(RGBA8));
    apb_flush();
    doorbell_cycle = cycle;

    // read watchdog of ctx 1
    iso_wait_irq(1, 20_000, seen);
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 1 raised no interrupt with a read that never returns");
    end else if (!iso_seen_issue[1]) begin
      env.check_fail("ctx 1 issued no read");
    end else begin
      // The read is outstanding inside the engine from some cycle before
      // ARVALID, which the ports do not show, so the halt may come a few
      // cycles early but never late.
      delay = iso_irq_rise[1] - iso_first_request[1];
      note($sformatf("ctx 1: first ARVALID at cycle %0d, accepted at %0d, interrupt at %0d, %0d cycles (watchdog %0d)",
                     iso_first_request[1], iso_first_issue[1], iso_irq_rise[1], delay, WD_CYCLES));
      if (delay < WD_CYCLES - 4 || delay > WD_CYCLES + 2) begin
        env.check_fail($sformatf("ctx 1 halted %0d cycles after its first ARVALID, expected %0d to %0d",
                                 delay, WD_CYCLES - 4, WD_CYCLES + 2));
      end
    end
    iso_expect(env.caddr(1, C_STATUS), 32'h3, 32'hF, "ctx 1 C_STATUS");
    iso_expect(env.caddr(1, C_FAULT_CODE), 32'(FAULT_WD_READ), 32'hF, "ctx 1 C_FAULT_CODE");
    iso_expect(env.caddr(1, C_IRQ_STATUS), 32'h2, 32'h7, "ctx 1 C_IRQ_STATUS");
    reg_read(env.caddr(1, C_FAULT_ADDR_LO), lo);
    reg_read(env.caddr(1, C_FAULT_ADDR_HI), hi);
    fault_addr = {hi[7:0], lo};
    env.checks_done++;
    if (fault_addr != 0) begin
      env.check_fail($sformatf("ctx 1 fault address 0x%010h, a watchdog fault records 0", fault_addr));
    end

    // job watchdog of ctx 2
    iso_wait_irq(2, 40_000, seen);
    job_irq_cycle = cycle;
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 2 raised no interrupt with a job whose writes never complete");
    end else begin
      note($sformatf("ctx 2: doorbell at cycle %0d, interrupt seen at %0d, %0d writes issued",
                     doorbell_cycle, job_irq_cycle, env.writes_seen));
      if (job_irq_cycle < doorbell_cycle + WD_CYCLES) begin
        env.check_fail("ctx 2 halted sooner than its watchdog allows");
      end
    end
    iso_expect(env.caddr(2, C_STATUS), 32'h3, 32'hF, "ctx 2 C_STATUS");
    iso_expect(env.caddr(2, C_FAULT_CODE), 32'(FAULT_WD_JOB), 32'hF, "ctx 2 C_FAULT_CODE");
    iso_expect(env.caddr(2, C_FAULT_ADDR_LO), 32'h0, 32'hFFFF_FFFF, "ctx 2 C_FAULT_ADDR_LO");
    iso_expect(env.caddr(2, C_FAULT_ADDR_HI), 32'h0, 32'hFF, "ctx 2 C_FAULT_ADDR_HI");
    iso_expect(env.caddr(2, C_IRQ_STATUS), 32'h2, 32'h7, "ctx 2 C_IRQ_STATUS");
    iso_expect(env.caddr(2, C_RING_CONS), 32'h0, 32'hFFFF, "ctx 2 C_RING_CONS");

    // ctx 0 carries on
    iso_expect(env.caddr(0, C_STATUS), 32'h1, 32'hF, "ctx 0 C_STATUS");
    iso_expect(env.caddr(0, C_FAULT_CODE), 32'h0, 32'hFFF, "ctx 0 C_FAULT_CODE");
    iso_expect(env.caddr(0, C_IRQ_STATUS), 32'h0, 32'h7, "ctx 0 C_IRQ_STATUS");
    iso_expect_irq(8'b0000_0110, "after both timeouts");

    // Every frame shows ctx 1 in its fill colour, because no read of its
    // texture ever returned.
    cfg = env.active_cfg[0];
    cfg.ctx_halted[1] = 1'b1;
    env.render(0, cfg, exp_pix, exp_prot);
    env.render(1, env.active_cfg[1], exp_right, exp_prot_right);
    reads_after_halt = int'(mem.reads_of_user[SID1]);
    iso_run_frames(2, 20_000, running);
    if (running) begin
      for (int f = frames_of(0) - 3; f < frames_of(0); f++) begin
        void'(compare_frame(0, f, exp_pix, exp_prot, TOL));
      end
      void'(compare_frame(1, frames_of(1) - 1, exp_right, exp_prot_right, TOL));
    end
    env.checks_done++;
    if (int'(mem.reads_of_user[SID1]) != reads_after_halt) begin
      env.check_fail($sformatf("halted ctx 1 issued %0d reads", int'(mem.reads_of_user[SID1]) -
                               reads_after_halt));
    end

    // Answer the held reads and writes late: they are dropped and change nothing.
    note("late responses");
    slr_tb_mem_pkg::release_holds();
    iso_run_frames(running ? 2 : 4, 40_000, running);
    if (running) begin
      for (int f = frames_of(0) - 2; f < frames_of(0); f++) begin
        void'(compare_frame(0, f, exp_pix, exp_prot, TOL));
      end
    end
    iso_expect(env.caddr(1, C_FAULT_CODE), 32'(FAULT_WD_READ), 32'hFFF, "ctx 1 C_FAULT_CODE after late data");
    iso_expect(env.caddr(2, C_FAULT_CODE), 32'(FAULT_WD_JOB), 32'hFFF, "ctx 2 C_FAULT_CODE after late responses");
    iso_expect(env.caddr(2, C_RING_CONS), 32'h0, 32'hFFFF, "ctx 2 C_RING_CONS after late responses");
    iso_expect(env.caddr(0, C_STATUS), 32'h1, 32'hF, "ctx 0 C_STATUS at the end");
    for (int poll = 0; poll < 1000; poll++) begin
      reg_read(env.gaddr(G_STATUS), lo);
      if (lo[0]) begin
        break;
      end
    end
    env.checks_done++;
    if (!lo[0]) begin
      env.check_fail("STATUS.IDLE never read 1 after every held response was released");
    end
  endtask

  // ---------------------------------------------------------------------------
  // descriptor errors

  // Submit one job of each context with the given fault, then check that
  // each context halts with its own code and the display goes on.
  typedef struct {
    int    ctx;
    int    word;
    int    unsigned set_bits;
    int    unsigned clear_bits;
    int    detail;
    string what;
  } iso_desc_case_t;

  function automatic iso_desc_case_t iso_case(input int ctx, input int word,
                                              input int unsigned set_bits,
                                              input int unsigned clear_bits, input int detail,
                                              input string what);
    iso_desc_case_t one;
    one.ctx = ctx;
    one.word = word;
    one.set_bits = set_bits;
    one.clear_bits = clear_bits;
    one.detail = detail;
    one.what = what;
    return one;
  endfunction

  task automatic iso_desc_round(input iso_desc_case_t cases[$], input bit read_fault_ctx7);
    logic [31:0] data;
    int unsigned exp_pix[];
    bit exp_prot[];
    int writes_before = int'(env.writes_seen);
    bit [7:0] expected_irq = 8'h0;

    foreach (cases[i]) begin
      longint unsigned entry;
      int unsigned word;
      job_submit(cases[i].ctx, .kind(WRITEBACK), .dst(WB_DST + 40'h1_0000 * cases[i].ctx),
                 .scale(FULL), .eye(LEFT), .fmt(RGBA8), .pitch(128), .doorbell(1'b0));
      entry = iso_entry(cases[i].ctx);
      word = slr_tb_mem_pkg::read32(entry + 4 * cases[i].word);
      word = (word & ~cases[i].clear_bits) | cases[i].set_bits;
      slr_tb_mem_pkg::write32(entry + 4 * cases[i].word, word);
      env.reg_write(env.caddr(cases[i].ctx, C_RING_PROD), 32'(env.ring_prod[cases[i].ctx]));
      expected_irq[cases[i].ctx] = 1'b1;
      note($sformatf("ctx %0d: descriptor with %s", cases[i].ctx, cases[i].what));
    end
    if (read_fault_ctx7) begin
      job_submit(7, .kind(WRITEBACK), .dst(WB_DST + 40'h7_0000), .scale(FULL), .eye(LEFT),
                 .fmt(RGBA8), .pitch(128));
      expected_irq[7] = 1'b1;
      note("ctx 7: descriptor fetch answered with DECERR");
    end
    run_frames(2);

    foreach (cases[i]) begin
      int c = cases[i].ctx;
      iso_expect(env.caddr(c, C_STATUS), 32'h3, 32'hF, $sformatf("ctx %0d C_STATUS", c));
      iso_expect(env.caddr(c, C_FAULT_CODE), (32'(cases[i].detail) << 8) | 32'(FAULT_DESC),
                 32'hF0F, $sformatf("ctx %0d C_FAULT_CODE (%s)", c, cases[i].what));
      iso_expect(env.caddr(c, C_IRQ_STATUS), 32'h2, 32'h7, $sformatf("ctx %0d C_IRQ_STATUS", c));
      iso_expect(env.caddr(c, C_RING_CONS), 32'h0, 32'hFFFF, $sformatf("ctx %0d C_RING_CONS", c));
    end
    if (read_fault_ctx7) begin
      logic [31:0] lo;
      logic [31:0] hi;
      longint unsigned fault_addr;
      iso_expect(env.caddr(7, C_STATUS), 32'h3, 32'hF, "ctx 7 C_STATUS");
      iso_expect(env.caddr(7, C_FAULT_CODE), 32'(FAULT_RD_DECERR), 32'hF, "ctx 7 C_FAULT_CODE");
      reg_read(env.caddr(7, C_FAULT_ADDR_LO), lo);
      reg_read(env.caddr(7, C_FAULT_ADDR_HI), hi);
      fault_addr = {hi[7:0], lo};
      env.checks_done++;
      if (fault_addr < env.ring_base[7] || fault_addr >= env.ring_base[7] + 64) begin
        env.check_fail($sformatf("ctx 7 fault address 0x%010h is not its descriptor", fault_addr));
      end
    end
    iso_expect(env.caddr(0, C_STATUS), 32'h1, 32'hF, "ctx 0 C_STATUS");
    iso_expect(env.caddr(0, C_FAULT_CODE), 32'h0, 32'hFFF, "ctx 0 C_FAULT_CODE");
    iso_expect_irq(expected_irq, "descriptor faults");
    env.checks_done++;
    if (int'(env.writes_seen) != writes_before) begin
      env.check_fail($sformatf("%0d writes from jobs with bad descriptors",
                               int'(env.writes_seen) - writes_before));
    end
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, frames_of(0) - 2, exp_pix, exp_prot, TOL));
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
  endtask

  // Reset contexts 1 to 7 together and check what the reset clears.
  task automatic iso_reset_contexts();
    logic [31:0] data;
    note("context reset of ctx 1 to 7");
    for (int c = 1; c < 8; c++) begin
      env.reg_write(env.caddr(c, C_RESET), 32'h1);
    end
    for (int c = 1; c < 8; c++) begin
      int polls = 0;
      do begin
        reg_read(env.caddr(c, C_STATUS), data);
        polls++;
      end while (data[CSTAT_RESETTING] && polls < 2000);
      iso_expect(env.caddr(c, C_STATUS), 32'h1, 32'hF, $sformatf("ctx %0d C_STATUS after reset", c));
      iso_expect(env.caddr(c, C_IRQ_STATUS), 32'h4, 32'h4, $sformatf("ctx %0d RESET_DONE", c));
      iso_expect(env.caddr(c, C_FAULT_CODE), 32'h0, 32'hFFFF_FFFF,
                 $sformatf("ctx %0d C_FAULT_CODE after reset", c));
      iso_expect(env.caddr(c, C_FAULT_ADDR_LO), 32'h0, 32'hFFFF_FFFF,
                 $sformatf("ctx %0d C_FAULT_ADDR_LO after reset", c));
      iso_expect(env.caddr(c, C_RING_PROD), 32'h0, 32'hFFFF, $sformatf("ctx %0d C_RING_PROD after reset", c));
      iso_expect(env.caddr(c, C_RING_CONS), 32'h0, 32'hFFFF, $sformatf("ctx %0d C_RING_CONS after reset", c));
      iso_expect(env.caddr(c, C_RING_BASE_LO), env.ring_base[c][31:0], 32'hFFFF_FFC0,
                 $sformatf("ctx %0d C_RING_BASE_LO kept", c));
      env.reg_write(env.caddr(c, C_IRQ_STATUS), 32'h7);
      env.ring_prod[c] = 0;
    end
    iso_expect_irq(8'h00, "after the context resets");
  endtask

  task automatic test_iso_desc_err();
    hmat_t h;
    logic [31:0] data;
    iso_desc_case_t cases[$];
    watchdog_cycles = 600_000;

    panel_setup(32, 32);
    iso_small_timing();
    env.bg_color(LEFT, pix_word(20, 40, 60));
    env.fill_texture(RGBA8, ISO_TEX_A, 256, 48, 48, 0);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h30), .prot(NONSECURE));
    for (int c = 1; c < 8; c++) begin
      ctx_open(c, .ways(8'b1100_0000), .sid(8'h30 + 8'(c)), .prot(NONSECURE),
               .best_effort(1'b1));
      env.ring_setup(c, ISO_RING + 40'h1000 * c, 1);
      env.reg_write(env.caddr(c, C_IRQ_ENABLE), 32'h2);
    end
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48));
    make_homography(h, -4.0, 1.1, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h));
    slr_tb_mem_pkg::add_err_range(env.ring_base[7], env.ring_base[7] + 127, AXI_RESP_DECERR);
    run_frames(1);

    // one error kind per context
    cases.push_back(iso_case(1, 0, 32'h7, 32'hFF, 1, "kind 7"));
    cases.push_back(iso_case(2, 0, 32'h200, 0, 2, "reserved bit 9 of word 0"));
    cases.push_back(iso_case(3, 1, 32'h20, 0, 3, "destination 32 bytes off alignment"));
    cases.push_back(iso_case(4, 3, 32'h40, 32'hFF_FFFF, 4, "pitch of 64 bytes for 32 pixels"));
    cases.push_back(iso_case(5, 0, 32'h2000, 32'h7000, 5, "format 2"));
    cases.push_back(iso_case(6, 0, 32'hB000, 32'h7000, 2,
                             "format 3 and reserved bit 15, the lower detail reported"));
    iso_desc_round(cases, 1'b1);
    iso_reset_contexts();
    slr_tb_mem_pkg::err_ranges.delete();

    // the other reserved places and more rule combinations
    cases.delete();
    cases.push_back(iso_case(1, 2, 32'h100, 0, 2, "reserved bit 8 of word 2"));
    cases.push_back(iso_case(2, 3, 32'h0100_0000, 0, 2, "reserved bit 24 of word 3"));
    cases.push_back(iso_case(3, 15, 32'h8000_0000, 0, 2, "reserved word 15"));
    cases.push_back(iso_case(4, 3, 32'hA0, 32'hFF_FFFF, 3, "pitch of 160 bytes"));
    cases.push_back(iso_case(5, 0, 32'h1002, 32'h70FF, 1, "kind 2 with format 1"));
    cases.push_back(iso_case(6, 3, 32'h0100_0060, 32'hFF_FFFF, 2,
                             "reserved bit 24 with a pitch of 96 bytes, the lowest detail reported"));
    cases.push_back(iso_case(7, 4, 32'h1, 0, 2, "reserved word 4"));
    iso_desc_round(cases, 1'b0);
    iso_reset_contexts();

    // a valid job after the resets runs to completion
    note("valid job of ctx 1 after its reset");
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h1);
    job_submit(1, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(LEFT), .fmt(RGBA8),
               .pitch(128));
    for (int poll = 0; poll < 400; poll++) begin
      reg_read(env.caddr(1, C_RING_CONS), data);
      if (data[15:0] == 16'd1) begin
        break;
      end
      wait_cycles(200);
    end
    env.checks_done++;
    if (data[15:0] != 16'd1) begin
      env.check_fail($sformatf("valid job of ctx 1 not done, RING_CONS %0d", data[15:0]));
    end else begin
      iso_expect(env.caddr(1, C_IRQ_STATUS), 32'h1, 32'h7, "ctx 1 JOB_DONE");
      iso_expect_irq(8'b0000_0010, "job done");
      env.check_writeback(LEFT, WB_DST, 128, RGBA8);
    end
  endtask

  // ---------------------------------------------------------------------------
  // context reset with reads outstanding

  task automatic test_iso_ctx_reset();
    hmat_t h;
    int unsigned exp_pix[];
    bit exp_prot[];
    logic [31:0] data;
    longint unsigned t_request;
    longint unsigned t_done;
    int f_request;
    int f_done;
    int line_request;
    int line_done;
    longint unsigned retire_limit;
    longint unsigned drain_limit;
    bit retire_pending;
    ref_eye_t cfg;
    int unsigned fill_pix[];
    bit fill_prot[];
    int old_reads;
    int during_reads;
    int reorders_before;
    bit seen;
    bit done;
    localparam bit [7:0] SID0 = 8'h44;
    localparam bit [7:0] SID1 = 8'h45;
    localparam int unsigned FILL1 = 32'hFF00_FF00;
    localparam int PITCH1 = 384;
    watchdog_cycles = 500_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(300, 200, 100));
    env.fill_texture(RGBA8, ISO_TEX_A, 384, 80, 80, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, PITCH1, 80, 48, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(SID1), .prot(NONSECURE), .fill(FILL1));
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h4);
    env.ring_setup(1, ISO_RING, 1);
    env.ring_setup(0, ISO_RING + 40'h1000, 1);
    ctx_open(2, .ways(8'b1111_0000), .sid(8'h46), .prot(NONSECURE), .best_effort(1'b1));
    env.ring_setup(2, ISO_RING + 40'h2000, 1);
    iso_pair_sid[0] = SID0;
    iso_pair_sid[1] = SID1;

    // ctx 1's layer covers only rows 32 to 63
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(384), .w(80), .h(80));
    layer_bind(1, .eye(LEFT), .layer(1), .base(ISO_TEX_B), .pitch(PITCH1), .w(80), .h(48),
               .border(32'h8080_8080));
    make_homography(h, 5.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -8.0, 1.2, 32.0, 48.0, 40.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(0), .y0(32), .x1(64), .y1(64));

    iso_track_lines = 1'b1;

    // Start the first, cold frame and reset ctx 1 while both contexts have
    // reads in flight.
    run_frames(0);
    while (!(mem.outstanding_user[SID1] >= 3 && mem.outstanding_user[SID0] >= 1)) begin
      @(posedge clk);
      if (frames_of(0) > 0) begin
        env.check_fail("no moment with reads of both contexts outstanding in the first frame");
        return;
      end
    end
    note($sformatf("reads outstanding: ctx 0 %0d, ctx 1 %0d, cross-context reorders so far %0d",
                   mem.outstanding_user[SID0], mem.outstanding_user[SID1], iso_cross_reorders));
    reorders_before = int'(iso_cross_reorders);
    f_request = frames_of(0);
    line_request = sink0.line;
    apb.write(env.caddr(1, C_RESET), 32'h1);
    t_request = cycle;
    old_reads = iso_old_reads(SID1, t_request);
    during_reads = int'(iso_issued_of[1]);
    note($sformatf("C_RESET of ctx 1 written, %0d of its reads in flight", old_reads));
    reg_read(env.caddr(1, C_RESET), data);
    note($sformatf("C_RESET reads %0d after the request", data[0]));

    // wait for RESET_DONE and submit a job in the first cycle after it
    iso_wait_irq(1, 100_000, seen);
    t_done = cycle;
    f_done = frames_of(0);
    line_done = sink0.line;
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 1 raised no RESET_DONE interrupt");
      return;
    end
    env.ring_prod[1] = 0;
    job_submit(1, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(LEFT), .fmt(RGBA8));

    // New texture contents from here on. Every read issued from now returns
    // them, so a stale line or a late fill shows the old contents.
    env.fill_texture(RGBA8, ISO_TEX_B, PITCH1, 80, 48, 0);
    during_reads = int'(iso_issued_of[1]) - during_reads;
    note($sformatf("reset done after %0d cycles; ctx 1 issued %0d reads during the reset",
                   t_done - t_request, during_reads));
    // RESET_DONE comes after the last response owed to the context, and at
    // most 32 cycles after the last of the request, that response and the
    // retire of the last quad issued before the request. The retire is not
    // visible at the ports, so the end of a row that no such quad can lie
    // below stands in for it. The lead is at most seven lines, and two more
    // rows are added as margin. A quad has retired once the display has sent
    // its row. Two cycles cover the sampling of the interrupt.
    retire_limit = 0;
    for (int i = 0; i < iso_line_start[0].size(); i++) begin
      if (iso_line_frame[0][i] == f_request && iso_line_index[0][i] == line_request + 10) begin
        retire_limit = iso_line_start[0][i];
      end
    end
    drain_limit = t_request;
    if (iso_last_done[1] > drain_limit) begin
      drain_limit = iso_last_done[1];
    end
    if (retire_limit > drain_limit) begin
      drain_limit = retire_limit;
    end
    note($sformatf("RESET_DONE at %0d: request %0d, last response %0d, line %0d sent by %0d",
                   t_done, t_request, iso_last_done[1], line_request + 9, retire_limit));

    // Take a stand-in row not yet started at RESET_DONE as a limit still to
    // come. The retire lies before it, so RESET_DONE cannot yet be late.
    retire_pending = retire_limit == 0 && f_done == f_request &&
                     line_done <= line_request + 10 && line_request + 10 < sink0.height;
    env.checks_done++;
    if (retire_pending) begin
      note($sformatf("line %0d of frame %0d not started at RESET_DONE, %0d cycles after %s",
                     line_request + 10, f_request, t_done - drain_limit,
                     "the later of the request and the last response"));
    end else if (retire_limit == 0) begin
      env.check_fail($sformatf("line %0d of frame %0d was not seen, so the drain bound cannot be checked",
                               line_request + 10, f_request));
    end else if (t_done > drain_limit + 32 + 2) begin
      env.check_fail($sformatf("RESET_DONE %0d cycles after the last drain event, bound 32",
                               t_done - drain_limit));
    end
    if (iso_old_reads(SID1, t_done - 2) != 0) begin
      env.check_fail($sformatf("RESET_DONE with %0d reads of ctx 1 from before it in flight",
                               iso_old_reads(SID1, t_done - 2)));
    end
    note($sformatf("cross-context reorders during the reset: %0d",
                   int'(iso_cross_reorders) - reorders_before));
    if (iso_cross_reorders == 0) begin
      env.check_fail("no response of one context overtook the other's, so interleaving was not exercised");
    end
    iso_expect(env.caddr(1, C_STATUS), 32'h1, 32'hF, "ctx 1 C_STATUS after the reset");
    iso_expect(env.caddr(1, C_IRQ_STATUS), 32'h4, 32'h7, "ctx 1 C_IRQ_STATUS after the reset");
    iso_expect(env.caddr(0, C_IRQ_STATUS), 32'h0, 32'h7, "ctx 0 C_IRQ_STATUS");
    iso_expect(env.caddr(0, C_STATUS), 32'h1, 32'hF, "ctx 0 C_STATUS");

    // clear the interrupt
    env.reg_write(env.caddr(1, C_IRQ_STATUS), 32'h4);
    iso_expect_irq(8'h00, "RESET_DONE cleared");

    // Rows 0 to 31 show ctx 0 alone in every frame. Frames that start after
    // the reset is done show ctx 1's new contents.
    iso_wait_frames(0, f_done + 3);
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    for (int f = f_request; f <= f_done; f++) begin
      void'(compare_frame(0, f, exp_pix, exp_prot, TOL, 0, 32));
    end

    // Rows issued while the reset ran show ctx 1 in its fill colour. With a
    // lead of at most eight lines, rows from eight below the line shown at
    // the request to the line shown when the reset ended qualify.
    cfg = env.active_cfg[0];
    cfg.ctx_halted[1] = 1'b1;
    env.render(0, cfg, fill_pix, fill_prot);
    note($sformatf("reset from line %0d of frame %0d to line %0d of frame %0d", line_request,
                   f_request, line_done, f_done));
    if (f_done == f_request && line_done > line_request + 8) begin
      iso_check_filled(0, f_request, fill_pix, fill_prot, line_request + 8, line_done);
    end else begin
      note("no rows issued wholly inside the reset, so the fill colour is not checked");
    end
    // The reset leaves ctx 1's lines invalid, so its first frame after the
    // reset may underrun.
    iso_check_filled(0, f_done + 1, exp_pix, exp_prot);
    void'(compare_frame(0, f_done + 2, exp_pix, exp_prot, TOL));

    // wait for the job
    iso_wait_job(1, 1, 60_000, done);
    env.checks_done++;
    if (!done) begin
      logic [31:0] status;
      reg_read(env.caddr(1, C_STATUS), status);
      reg_read(env.caddr(1, C_RING_CONS), data);
      env.check_fail($sformatf("job of ctx 1 not done: RING_CONS %0d, C_STATUS 0x%0h", data[15:0],
                               status));
    end else begin
      iso_expect(env.caddr(1, C_FAULT_CODE), 32'h0, 32'hFFF, "ctx 1 C_FAULT_CODE after the job");
      env.check_writeback(LEFT, WB_DST, 256, RGBA8);
    end

    // Jobs of a best-effort context and of real-time ctx 0, neither reset,
    // tell a job lost in the reset apart from one that a real-time context
    // cannot run.
    note("jobs of ctx 2 (best-effort) and ctx 0 (real-time) for comparison");
    job_submit(2, .kind(WRITEBACK), .dst(WB_DST + 40'h20_0000), .scale(FULL), .eye(LEFT),
               .fmt(RGBA8));
    iso_wait_job(2, 1, 60_000, done);
    env.checks_done++;
    if (!done) begin
      env.check_fail("job of best-effort ctx 2 not done");
    end else begin
      note("job of best-effort ctx 2 done");
    end
    job_submit(0, .kind(WRITEBACK), .dst(WB_DST + 40'h10_0000), .scale(FULL), .eye(LEFT),
               .fmt(RGBA8));
    iso_wait_job(0, 1, 60_000, done);
    env.checks_done++;
    if (!done) begin
      env.check_fail("job of real-time ctx 0 not done");
    end else begin
      note("job of real-time ctx 0 done");
    end

    // Reset best-effort ctx 2, whose jobs run, and submit its next job in
    // the first cycle after the RESET_DONE interrupt.
    note("context reset of best-effort ctx 2 and a job in the first cycle after it");
    env.reg_write(env.caddr(2, C_IRQ_ENABLE), 32'h4);
    env.reg_write(env.caddr(2, C_RESET), 32'h1);
    apb_flush();
    iso_wait_irq(2, 100_000, seen);
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 2 raised no RESET_DONE interrupt");
    end else begin
      env.ring_prod[2] = 0;
      for (int y = 0; y < 64; y++) begin
        for (int x = 0; x < 64; x++) begin
          slr_tb_mem_pkg::write32(WB_DST + 40'h30_0000 + y * 256 + 4 * x, 32'h0);
        end
      end
      job_submit(2, .kind(WRITEBACK), .dst(WB_DST + 40'h30_0000), .scale(FULL), .eye(LEFT),
                 .fmt(RGBA8));
      iso_wait_job(2, 1, 60_000, done);
      env.checks_done++;
      if (!done) begin
        env.check_fail("job of ctx 2 submitted in the first cycle after its reset not done");
      end else begin
        iso_expect(env.caddr(2, C_FAULT_CODE), 32'h0, 32'hFFF, "ctx 2 C_FAULT_CODE after the job");
        env.check_writeback(LEFT, WB_DST + 40'h30_0000, 256, RGBA8);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // underrun recovery

  task automatic test_iso_underrun_recover();
    int unsigned exp_pix[];
    bit exp_prot[];
    longint unsigned released;
    longint unsigned line_time = 0;
    int filled_lines = 0;
    int late_lines = 0;
    int last_filled = -1;
    int stall_frame;
    watchdog_cycles = 600_000;

    iso_thrash_setup(450, 1200);
    iso_track_lines = 1'b1;
    run_frames(2);
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, 1, exp_pix, exp_prot, TOL));

    // longest line period of a frame without a stall
    for (int i = 1; i < iso_line_start[0].size(); i++) begin
      if (iso_line_frame[0][i] == 1 && iso_line_index[0][i] > 0) begin
        longint unsigned period = iso_line_start[0][i] - iso_line_start[0][i - 1];
        if (period > line_time) begin
          line_time = period;
        end
      end
    end
    note($sformatf("line time %0d cycles", line_time));
    if (line_time == 0) begin
      env.check_fail("no line time measured");
      return;
    end

    // Stall the reads for sixteen line times from line 20 of frame 2, which
    // takes the lead far below -2.
    stall_frame = frames_of(0);
    iso_stall_reads(20, 16 * int'(line_time), released);
    iso_wait_frames(0, stall_frame + 2);

    // No line that starts more than two line times after the release is filled.
    for (int i = 0; i < iso_line_start[0].size(); i++) begin
      if (iso_line_frame[0][i] >= stall_frame && iso_line_fills[0][i] != 0) begin
        filled_lines++;
        last_filled = i;
        if (iso_line_start[0][i] > released + 2 * line_time) begin
          late_lines++;
          if (late_lines <= 5) begin
            $display("  frame %0d line %0d starts %0d cycles after the release with %0d fill beats",
                     iso_line_frame[0][i], iso_line_index[0][i], iso_line_start[0][i] - released,
                     iso_line_fills[0][i]);
          end
        end
      end
    end
    env.checks_done++;
    note($sformatf("%0d lines with fill after the stall; last at frame %0d line %0d, %0d cycles after the release",
                   filled_lines, last_filled < 0 ? -1 : iso_line_frame[0][last_filled],
                   last_filled < 0 ? -1 : iso_line_index[0][last_filled],
                   last_filled < 0 ? 0 : longint'(iso_line_start[0][last_filled]) - longint'(released)));
    if (filled_lines == 0) begin
      env.check_fail("the stall caused no underrun, so recovery was not exercised");
    end
    if (late_lines != 0) begin
      env.check_fail($sformatf("%0d filled lines start more than two line times after the stall ended",
                               late_lines));
    end

    // the pixels that were sent equal the model, and the next frame is whole
    iso_check_filled(0, stall_frame, exp_pix, exp_prot);
    void'(compare_frame(0, stall_frame + 1, exp_pix, exp_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // block reset

  // Assert reset at the edge that starts the access phase of the next APB
  // transfer, with the memory kept running for all but the last two cycles
  // so that it offers responses to a block in reset. Write responses come 10
  // to 60 cycles after their data, so the reset must be longer than that.
  task automatic iso_reset_in_access(input int cycles);
    do begin
      @(negedge clk);
    end while (!(psel && !penable));
    @(posedge clk);
    rst_n <= 1'b0;
    note($sformatf("block reset during the access to 0x%04h", paddr));
    slr_tb_mem_pkg::release_holds();
    repeat (cycles - 2) @(posedge clk);
    mem_rst_n <= 1'b0;
    repeat (2) @(posedge clk);

    // Take the sinks' counts while reset holds them still. Taken before the wait for the
    // access, they would count the fill beats that an underrunning output sends in that wait
    // as sent after reset, one or more beats beyond UNDERRUN_CNT.
    frames_before_reset[0] = frames_of(0);
    frames_before_reset[1] = frames_of(1);
    underruns_before_reset[0] = sink0.underrun_beats;
    underruns_before_reset[1] = sink1.underrun_beats;
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    env.mirror_reset();
    env.scoreboard_reset();
    iso_clear_reads();
    @(negedge clk);
  endtask

  task automatic iso_reset_values();
    iso_expect(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, "ID");
    iso_expect(env.gaddr(G_CTRL), 32'h0, 32'hF, "CTRL");
    iso_expect(env.gaddr(G_STATUS), 32'h1, 32'h1, "STATUS");
    iso_expect(env.gaddr(G_IRQ_STATUS), 32'h0, 32'hF, "IRQ_STATUS");
    iso_expect(env.gaddr(G_IRQ_ENABLE), 32'h0, 32'hF, "IRQ_ENABLE");
    iso_expect(env.gaddr(G_UNDERRUN_CNT0), 32'h0, 32'hFFFF_FFFF, "UNDERRUN_CNT0");
    iso_expect(env.gaddr(G_FRAME_COUNT), 32'h0, 32'hFFFF_FFFF, "FRAME_COUNT");
    iso_expect(env.gaddr(G_SLOT_OWNER), 32'h0, 32'hFFFF_FFFF, "SLOT_OWNER");
    iso_expect(env.gaddr(G_BG_COLOR1), 32'h0, 32'h3FFF_FFFF, "BG_COLOR1");
    for (int c = 0; c < 3; c++) begin
      iso_expect(env.caddr(c, C_CTRL), 32'h0, 32'h1, $sformatf("ctx %0d C_CTRL", c));
      iso_expect(env.caddr(c, C_STATUS), 32'h0, 32'hF, $sformatf("ctx %0d C_STATUS", c));
      iso_expect(env.caddr(c, C_IRQ_STATUS), 32'h0, 32'h7, $sformatf("ctx %0d C_IRQ_STATUS", c));
      iso_expect(env.caddr(c, C_IRQ_ENABLE), 32'h0, 32'h7, $sformatf("ctx %0d C_IRQ_ENABLE", c));
      iso_expect(env.caddr(c, C_RING_PROD), 32'h0, 32'hFFFF, $sformatf("ctx %0d C_RING_PROD", c));
      iso_expect(env.caddr(c, C_RING_CONS), 32'h0, 32'hFFFF, $sformatf("ctx %0d C_RING_CONS", c));
      iso_expect(env.caddr(c, C_FAULT_CODE), 32'h0, 32'hFFF, $sformatf("ctx %0d C_FAULT_CODE", c));
    end
    iso_expect_irq(8'h00, "after reset");
    env.checks_done++;
    if (irq !== 1'b0) begin
      env.check_fail("o_irq high after reset");
    end
  endtask

  // Both eyes with a layer each and a writeback job of a third context.
  task automatic iso_traffic_setup();
    hmat_t h;
    panel_setup(32, 32);
    iso_small_timing();
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, ISO_TEX_A, 256, 48, 48, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, 256, 48, 48, 2);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h10), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h11), .prot(NONSECURE));
    ctx_open(2, .ways(8'b1111_0000), .sid(8'h12), .prot(NONSECURE), .best_effort(1'b1));
    env.reg_write(env.caddr(2, C_IRQ_ENABLE), 32'h7);
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48));
    layer_bind(1, .eye(RIGHT), .layer(0), .base(ISO_TEX_B), .pitch(256), .w(48), .h(48));
    make_homography(h, -5.0, 1.2, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, 7.0, 0.9, 16.0, 16.0, 22.0, 25.0);
    pose_write(.eye(RIGHT), .h(h));
    env.ring_setup(2, ISO_RING, 2);
    engine_start(2'b11);
  endtask

  task automatic test_iso_block_reset();
    logic [31:0] data;
    int unsigned exp_pix[];
    bit exp_prot[];
    int quiet_errors = 0;
    int waited = 0;
    watchdog_cycles = 500_000;
    strict_reset_ports = 1'b1;

    // a reset alone, with every port offered a transfer in the first cycle
    note("reset alone");
    mem.set_backpressure(0, 0, 0, 0, 0);
    sink0.start();
    sink1.start();
    block_reset(6, 1'b1);
    apb.post_read_check(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, APB_PRIV_SECURE, "ID");
    apb.post_read_check(env.gaddr(G_STATUS), 32'h1, 32'h1, APB_PRIV_SECURE, "STATUS");
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      if (n == 0) begin
        env.checks_done++;
        if (!(arready && awready && disp_tready[0] && disp_tready[1] && psel && !penable)) begin
          env.check_fail($sformatf("first cycle after reset: arready %b awready %b tready %b psel %b penable %b",
                                   arready, awready, disp_tready, psel, penable));
        end
      end
      if (arvalid || awvalid || wvalid || |disp_tvalid) begin
        quiet_errors++;
      end
    end
    env.checks_done++;
    if (quiet_errors != 0) begin
      env.check_fail($sformatf("%0d cycles with a transfer offered by an idle engine after reset",
                               quiet_errors));
    end
    iso_reset_values();
    mem.set_backpressure(10, 10, 10, 10, 10);
    sink0.stop();
    sink1.stop();

    // traffic on every port
    note("traffic on every port");
    iso_traffic_setup();

    // Once eye 1 has sent its first lines, hold its remaining reads and the
    // job's write responses, so both stay outstanding until the reset.
    run_frames(0);
    while (sink1.line < 2) begin
      @(posedge clk);
    end
    slr_tb_mem_pkg::add_hold_range(ISO_TEX_B, ISO_TEX_B + 256 * 49 - 1);
    slr_tb_mem_pkg::add_hold_range(WB_DST, WB_DST + 40'h10_0000 - 1);
    job_submit(2, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(LEFT), .fmt(RGBA8));
    while (!(mem.pending_write_responses() > 0 && mem.outstanding_reads() > 0 &&
             iso_mid_frame(0) && iso_mid_frame(1))) begin
      @(posedge clk);
      waited++;
      if (waited == 40_000) begin
        env.check_fail($sformatf("no moment with reads %0d and writes %0d outstanding inside frames",
                                 mem.outstanding_reads(), mem.outstanding_writes()));
        return;
      end
    end
    note($sformatf("reads %0d and writes %0d outstanding (%0d write responses held), both outputs inside a frame",
                   mem.outstanding_reads(), mem.outstanding_writes(),
                   mem.pending_write_responses()));
    for (int n = 0; n < 4; n++) begin
      apb.post_read_check(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, APB_PRIV_SECURE, "ID");
    end
    iso_reset_in_access(80);
    env.checks_done++;
    note($sformatf("in reset the memory offered read data in %0d cycles and write responses in %0d",
                   iso_rvalid_in_reset, iso_bvalid_in_reset));
    if (apb.aborted != 1) begin
      env.check_fail($sformatf("%0d APB accesses cut by the reset, expected 1", apb.aborted));
    end
    if (iso_rvalid_in_reset == 0 || iso_bvalid_in_reset == 0) begin
      env.check_fail("the memory did not offer both read data and a write response during reset");
    end
    if (iso_irq_in_reset != 0) begin
      env.check_fail($sformatf("interrupt outputs high in %0d cycles of reset", iso_irq_in_reset));
    end

    // accesses in the first cycle after reset, then the reset values
    apb.post_read_check(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, APB_PRIV_SECURE, "ID");
    env.reg_write(env.gaddr(G_BG_COLOR0), pix_word(7, 8, 9));
    apb.post_read_check(env.gaddr(G_BG_COLOR0), pix_word(7, 8, 9), 32'h3FFF_FFFF, APB_PRIV_SECURE,
                        "BG_COLOR0");
    apb_flush();
    iso_reset_values();

    // a fresh start with a job
    note("fresh start after the reset");
    sink0.stop();
    sink1.stop();
    iso_traffic_setup();
    run_frames(1);
    job_submit(2, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(RIGHT), .fmt(RGBA8));
    run_frames(2);
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
    env.render(1, env.active_cfg[1], exp_pix, exp_prot);
    void'(compare_frame(1, frames_of(1) - 1, exp_pix, exp_prot, TOL));
    for (int poll = 0; poll < 400; poll++) begin
      reg_read(env.caddr(2, C_RING_CONS), data);
      if (data[15:0] == 16'd1) begin
        break;
      end
      wait_cycles(200);
    end
    env.checks_done++;
    if (data[15:0] != 16'd1) begin
      env.check_fail($sformatf("job after the reset not done, RING_CONS %0d", data[15:0]));
    end else begin
      env.check_writeback(RIGHT, WB_DST, 128, RGBA8);
    end
  endtask

  // ---------------------------------------------------------------------------
  // interrupts

  // Check one W1C source of a context against its enable and clear.
  task automatic iso_irq_source(input int ctx, input int bit_index, input string what);
    logic [31:0] data;
    note($sformatf("ctx %0d %s interrupt", ctx, what));
    iso_expect(env.caddr(ctx, C_IRQ_STATUS), 32'h1 << bit_index, 32'h7,
               $sformatf("ctx %0d C_IRQ_STATUS with %s", ctx, what));
    iso_expect_irq(8'h00, $sformatf("%s masked", what));

    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h7 & ~(32'h1 << bit_index));
    iso_expect_irq(8'h00, $sformatf("%s with the other enables", what));
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h1 << bit_index);
    iso_expect_irq(8'h1 << ctx, $sformatf("%s enabled", what));

    // a clear without its byte strobe, and a write of zero, leave the bit
    apb.write(env.caddr(ctx, C_IRQ_STATUS), 32'h7, 4'h0, APB_PRIV_SECURE);
    env.reg_write(env.caddr(ctx, C_IRQ_STATUS), 32'h0);
    iso_expect_irq(8'h1 << ctx, $sformatf("%s after writes that clear nothing", what));
    iso_expect(env.caddr(ctx, C_IRQ_STATUS), 32'h1 << bit_index, 32'h7,
               $sformatf("ctx %0d C_IRQ_STATUS kept", ctx));

    env.reg_write(env.caddr(ctx, C_IRQ_STATUS), 32'h1 << bit_index);
    iso_expect_irq(8'h00, $sformatf("%s cleared", what));
    iso_expect(env.caddr(ctx, C_IRQ_STATUS), 32'h0, 32'h7,
               $sformatf("ctx %0d C_IRQ_STATUS cleared", ctx));
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h0);
  endtask

  // Check one global source against IRQ_ENABLE and its clear, in vertical
  // blanking where neither source can fire again.
  task automatic iso_global_source(input int bit_index, input string what);
    note($sformatf("global %s interrupt", what));
    iso_wait_frames(0, frames_of(0) + 1);
    iso_expect(env.gaddr(G_IRQ_STATUS), 32'h1 << bit_index, 32'h1 << bit_index,
               $sformatf("IRQ_STATUS.%s", what));
    apb_flush();
    @(negedge clk);
    env.checks_done++;
    if (irq !== 1'b0) begin
      env.check_fail($sformatf("o_irq high with %s masked", what));
    end
    env.reg_write(env.gaddr(G_IRQ_ENABLE), 32'h1 << bit_index);
    apb_flush();
    @(negedge clk);
    env.checks_done++;
    if (irq !== 1'b1) begin
      env.check_fail($sformatf("o_irq low with %s enabled", what));
    end
    env.reg_write(env.gaddr(G_IRQ_STATUS), 32'h1 << bit_index);
    apb_flush();
    @(negedge clk);
    env.checks_done++;
    if (irq !== 1'b0) begin
      env.check_fail($sformatf("o_irq high after %s was cleared", what));
    end
    iso_expect(env.gaddr(G_IRQ_STATUS), 32'h0, 32'h1 << bit_index,
               $sformatf("IRQ_STATUS.%s cleared", what));
    env.reg_write(env.gaddr(G_IRQ_ENABLE), 32'h0);
  endtask

  task automatic test_iso_irq();
    logic [31:0] data;
    int unsigned exp_pix[];
    bit exp_prot[];
    longint unsigned released;
    int stall_frame;
    watchdog_cycles = 800_000;

    iso_thrash_setup(450, 2000);
    ctx_open(1, .ways(8'b0011_0000), .sid(8'h71), .prot(NONSECURE), .best_effort(1'b1));
    ctx_open(2, .ways(8'b1100_0000), .sid(8'h72), .prot(NONSECURE), .best_effort(1'b1));
    env.ring_setup(1, ISO_RING, 1);
    env.ring_setup(2, ISO_RING + 40'h1000, 1);
    run_frames(2);
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, 1, exp_pix, exp_prot, TOL));

    // JOB_DONE of ctx 1
    job_submit(1, .kind(WRITEBACK), .dst(WB_DST), .scale(HALF), .eye(LEFT), .fmt(RGBA8));
    for (int poll = 0; poll < 400; poll++) begin
      reg_read(env.caddr(1, C_RING_CONS), data);
      if (data[15:0] == 16'd1) begin
        break;
      end
      wait_cycles(300);
    end
    env.checks_done++;
    if (data[15:0] != 16'd1) begin
      env.check_fail($sformatf("job of ctx 1 not done, RING_CONS %0d", data[15:0]));
    end
    iso_irq_source(1, CIRQ_JOB_DONE, "JOB_DONE");

    // FAULT of ctx 2 from a descriptor of unknown kind
    job_submit(2, .kind(9), .dst(WB_DST + 40'h10_0000), .scale(FULL), .eye(LEFT), .fmt(RGBA8));
    wait_cycles(3000);
    iso_expect(env.caddr(2, C_FAULT_CODE), 32'h105, 32'hF0F, "ctx 2 C_FAULT_CODE");
    iso_irq_source(2, CIRQ_FAULT, "FAULT");
    iso_expect(env.caddr(2, C_STATUS), 32'h3, 32'hF, "ctx 2 still halted after the clear");

    // RESET_DONE of ctx 2
    env.reg_write(env.caddr(2, C_RESET), 32'h1);
    wait_cycles(3000);
    iso_expect(env.caddr(2, C_STATUS), 32'h1, 32'hF, "ctx 2 C_STATUS after the reset");
    iso_irq_source(2, CIRQ_RESET_DONE, "RESET_DONE");

    // global FRAME0 and UNDERRUN0
    iso_global_source(GIRQ_FRAME0, "FRAME0");
    stall_frame = frames_of(0);
    iso_stall_reads(16, 3000, released);
    iso_wait_frames(0, stall_frame + 1);
    iso_global_source(GIRQ_UNDERRUN0, "UNDERRUN0");
    reg_read(env.gaddr(G_UNDERRUN_CNT0), data);
    note($sformatf("UNDERRUN_CNT0 %0d after the stall", data));
    env.checks_done++;
    if (data == 0) begin
      env.check_fail("the stall caused no underrun");
    end
    env.reg_write(env.gaddr(G_UNDERRUN_CNT0), 32'h0);
    iso_expect(env.gaddr(G_UNDERRUN_CNT0), 32'h0, 32'hFFFF_FFFF, "UNDERRUN_CNT0 after a write");
    underruns_before_reset[0] = sink0.underrun_beats;

    // the display around the stall
    iso_check_filled(0, stall_frame, exp_pix, exp_prot);
    run_frames(1);
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // shared MSHRs, read IDs and writeback state of real-time isolation

  localparam longint unsigned SHARE_TEX = 40'h8A_0000_0000;
  localparam longint unsigned SHARE_TEX_STRIDE = 40'h0010_0000;
  localparam longint unsigned SHARE_MESH = 40'h8B_0000_0000;
  localparam longint unsigned SHARE_DST_OLD = 40'h92_0000_0000;
  localparam longint unsigned SHARE_DST_NEW = 40'h92_1000_0000;
  localparam longint unsigned SHARE_DST_HELD = 40'h92_2000_0000;
  localparam int unsigned SHARE_FILL[8] = '{32'hFF10_20F0, 32'hFF40_E040, 32'hFFE0_4010,
                                            32'hFF20_C0C0, 32'hFFC0_20C0, 32'hFF80_8000,
                                            32'hFF00_80FF, 32'hFF60_6060};

  // Count the cycles in which each context is flagged limited and each eye
  // is below the lead floor, and both for eye 0 and ctx 0 together.
  bit              share_count_on = 1'b0;
  longint unsigned share_cycles = 0;
  longint unsigned share_limited[8] = '{default: 0};
  longint unsigned share_lead_low[2] = '{default: 0};
  longint unsigned share_low_and_limited = 0;
  int              share_ids_busy = 0;
  int              share_ids_busy_max = 0;
  int              share_sid = -1;
  int              share_out_max = 0;
  longint unsigned share_old_writes = 0;
  longint unsigned share_old_after = 0;
  longint unsigned share_old_mark = 0;

  always @(posedge clk) begin
    if (rst_n && share_count_on) begin
      share_cycles++;
      for (int c = 0; c < 8; c++) begin
        if (u_dut.ctx_limited[c]) begin
          share_limited[c]++;
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (u_dut.lead_low[e]) begin
          share_lead_low[e]++;
        end
      end
      if (u_dut.lead_low[0] && u_dut.ctx_limited[0]) begin
        share_low_and_limited++;
      end
    end

    // IDs of one stream with reads outstanding, from the read monitor
    if (rst_n && share_sid >= 0) begin
      int busy;
      busy = 0;
      for (int i = 0; i < 16; i++) begin
        foreach (iso_reads[i][k]) begin
          if (iso_reads[i][k].user == share_sid) begin
            busy++;
            break;
          end
        end
      end
      share_ids_busy = busy;
      if (busy > share_ids_busy_max) begin
        share_ids_busy_max = busy;
      end
      if (mem.outstanding_user[share_sid] > share_out_max) begin
        share_out_max = mem.outstanding_user[share_sid];
      end
    end

    // writes to the old job's image, and those after a marked cycle
    if (rst_n && awvalid && awready && awaddr >= SHARE_DST_OLD &&
        awaddr < SHARE_DST_OLD + 40'h10_0000) begin
      share_old_writes++;
      if (share_old_mark != 0 && longint'(cycle) > share_old_mark) begin
        share_old_after++;
      end
    end
  end

  function automatic void share_count_start();
    share_cycles = 0;
    share_low_and_limited = 0;
    for (int c = 0; c < 8; c++) begin
      share_limited[c] = 0;
    end
    share_lead_low = '{0, 0};
    share_count_on = 1'b1;
  endfunction

  // Check that every pixel of a held frame equals the model with the frame's
  // released slots in their owners' fill colours, and that only the given
  // contexts were released. Counts the pixels that the releases changed.
  // With fill_missed set, beats of underrun fill are a missed underrun
  // target rather than an error.
  function automatic void share_check_either(input int eye, input int frame, input bit [7:0] ctxs,
                                             input bit fill_allowed, input string what,
                                             output int fill_pixels, input bit fill_missed = 1'b0);
    int unsigned seen[];
    int unsigned normal_pix[];
    int unsigned release_pix[];
    bit prot[];
    ref_eye_t cfg = env.active_cfg[eye];
    bit [7:0] owners = 8'h00;
    int slots;
    int mismatches = 0;
    int fill_beats = 0;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    fill_pixels = 0;
    env.checks_done++;
    if (!got) begin
      env.check_fail($sformatf("%s: eye %0d frame %0d is not held by the sink", what, eye, frame));
      return;
    end

    // model without and with the frame's releases
    env.render(eye, cfg, normal_pix, prot);
    slots = env.render_frame(eye, frame, cfg, release_pix, prot);
    foreach (env.releases[i]) begin
      if (!env.releases[i].be && env.releases[i].eye == eye && env.releases[i].frame == frame) begin
        owners[env.releases[i].owner] = 1'b1;
      end
    end

    // compare every pixel outside the beats of fill
    for (int i = 0; i < seen.size(); i++) begin
      if (i % 2 == 0 && seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color &&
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
        $display("  %s: frame %0d pixel (%0d,%0d) 0x%08h, model 0x%08h, with releases 0x%08h", what,
                 frame, i % cfg.width, i / cfg.width, seen[i], normal_pix[i], release_pix[i]);
      end
    end
    note($sformatf("%s: eye %0d frame %0d, %0d released slots of ctxs %08b, %0d pixels differ, %0d changed by the releases, %0d fill beats",
                   what, eye, frame, slots, owners, mismatches, fill_pixels, fill_beats));
    if (mismatches != 0) begin
      env.check_fail($sformatf("%s: %0d pixels of eye %0d frame %0d differ from the model with its released slots",
                               what, mismatches, eye, frame));
    end
    if ((owners & ~ctxs) != 0) begin
      env.check_fail($sformatf("%s: eye %0d frame %0d has released slots of ctxs %08b, expected only %08b",
                               what, eye, frame, owners, ctxs));
    end
    if (fill_beats != 0 && !fill_allowed && fill_missed) begin
      env.target_miss("underrun", $sformatf("%s: eye %0d frame %0d has %0d beats of underrun fill",
                                            what, eye, frame, fill_beats));
    end else if (fill_beats != 0 && !fill_allowed) begin
      env.check_fail($sformatf("%s: eye %0d frame %0d has %0d beats of underrun fill", what, eye,
                               frame, fill_beats));
    end
  endfunction

  // Ctx 0 thrashes a layer of eye 0 in two ways, so its misses never stop.
  // Ctxs 1 to 3 own layers 1 to 3 of eye 0 in three bands, each with an MSHR
  // cap of 48 and a bucket that refills 1 byte/us, so together they could
  // take all 128 MSHRs and keep them.
  task automatic test_iso_mshr_reserve();
    hmat_t h;
    int first;
    int fill_pixels;
    int fill_total = 0;
    int underruns;
    bit done;
    localparam int FRAMES = 5;
    localparam int LIMITED_CAP = 48;
    watchdog_cycles = 1_500_000;

    iso_thrash_setup(450, 1200);
    for (int c = 1; c <= 3; c++) begin
      longint unsigned tex = SHARE_TEX + longint'(c) * SHARE_TEX_STRIDE;
      env.fill_texture(RGBA8, tex, 384, 96, 96, c);
      ctx_open(c, .ways(c == 2 ? 8'b0011_0000 : 8'b0000_1100), .rd_bytes_per_us(1),
               .sid(8'h70 + 8'(c)), .prot(NONSECURE), .depth(64), .out_cap(LIMITED_CAP),
               .mshr_cap(LIMITED_CAP), .fill(SHARE_FILL[c]));
      layer_bind(c, .eye(LEFT), .layer(c), .fmt(RGBA8), .base(tex), .pitch(384), .w(96), .h(96),
                 .border(32'h8040_2010));
      make_homography(h, 4.0 * c, 1.2, 32.0, 32.0, 48.0, 48.0);
      pose_write(.eye(LEFT), .h(h), .layer(c), .x0(0), .y0(8 + 16 * (c - 1)), .x1(64),
                 .y1(8 + 16 * c));
    end

    // cold frame, then the measured frames
    run_frames(1);
    first = frames_of(0);
    underruns = underrun_beats_of(0);
    share_count_start();
    iso_run_frames(FRAMES, 200_000, done);
    share_count_on = 1'b0;
    underruns = underrun_beats_of(0) - underruns;
    note($sformatf("%0d cycles: ctxs 1 to 3 limited in %0d, %0d and %0d, eye 0 below the lead floor in %0d",
                   share_cycles, share_limited[1], share_limited[2], share_limited[3],
                   share_lead_low[0]));
    note($sformatf("reads of ctxs 1 to 3: %0d %0d %0d, of ctx 0: %0d", mem.reads_of_user[8'h71],
                   mem.reads_of_user[8'h72], mem.reads_of_user[8'h73], mem.reads_of_user[8'h70]));

    // the limited contexts must be limited, or they hold nothing back
    env.checks_done++;
    for (int c = 1; c <= 3; c++) begin
      if (share_limited[c] < share_cycles / 2) begin
        env.check_fail($sformatf("ctx %0d was limited in %0d of %0d cycles, so the case is void", c,
                                 share_limited[c], share_cycles));
      end
    end

    // ctx 0's eye keeps its rate and shows ctx 0's pixels
    env.checks_done++;
    $display("output 0: %0d underrun beats after the cold frame (bound 0)", underruns);
    if (underruns != 0) begin
      env.target_miss("underrun", $sformatf("output 0 sent %0d underrun beats beside limited ctxs holding MSHRs",
                                            underruns));
    end
    // the sink holds the last four frames
    first = (first > frames_of(0) - 4) ? first : frames_of(0) - 4;
    for (int f = first; f < frames_of(0); f++) begin
      share_check_either(0, f, 8'b0000_1110, 1'b0, "MSHR reserve", fill_pixels, 1'b1);
      fill_total += fill_pixels;
    end
    note($sformatf("%0d pixels in the limited contexts' fill colours", fill_total));
  endtask

  // Ctx 0 minifies a layer 4x in two ways at 400 cycles of latency. Alone
  // it may use all nine of its IDs and is bound by the MSHRs. With ctxs 1
  // to 4 open and idle, five real-time contexts share the lendable IDs and
  // ctx 0 holds one of them, so two IDs carry 128 reads, half the reads of
  // the MSHRs.
  task automatic share_id_phase(input bit crowded, output int underruns, output int reads_max,
                                output int ids_max);
    hmat_t h;
    int first;
    int fill_pixels;
    int fill_total = 0;
    bit done;
    int hblank = 240;
    localparam int FRAMES = 5;
    localparam bit [7:0] SID = 8'h78;
    string name = crowded ? "five real-time contexts" : "ctx 0 alone";

    // The load is about 105 / line time reads per cycle. A line of 287
    // cycles asks for 57% of the 255 reads that ctx 0 may have outstanding
    // at 400 cycles and 114% of the 128 that two IDs carry.
    void'($value$plusargs("ID_SHARE_HBLANK=%d", hblank));

    note($sformatf("phase with %s", name));
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.fill_texture(RGBA8, SHARE_TEX, 1024, 256, 256, 0);
    ctx_open(0, .ways(8'b0000_0011), .sid(SID), .prot(NONSECURE), .out_cap(255), .mshr_cap(255),
             .fill(SHARE_FILL[0]));
    if (crowded) begin
      for (int c = 1; c <= 4; c++) begin
        ctx_open(c, .ways(8'b0000_1100), .sid(8'h78 + 8'(c)), .prot(NONSECURE));
      end
    end
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(SHARE_TEX), .pitch(1024), .w(256),
               .h(256));
    make_homography(h, 3.0, 4.0, 32.0, 32.0, 128.0, 128.0);
    pose_write(.eye(LEFT), .h(h));
    mem.set_latency(400, 400);
    sink_timing(173, hblank, 1000);
    share_sid = SID;
    share_out_max = 0;
    share_ids_busy_max = 0;

    run_frames(1);
    first = frames_of(0);
    underruns = underrun_beats_of(0);
    share_count_start();
    iso_run_frames(FRAMES, 300_000, done);
    share_count_on = 1'b0;
    underruns = underrun_beats_of(0) - underruns;
    reads_max = share_out_max;
    ids_max = share_ids_busy_max;
    note($sformatf("%s: %0d cycles, ctx 0 limited in %0d, eye 0 below the lead floor in %0d, both in %0d",
                   name, share_cycles, share_limited[0], share_lead_low[0], share_low_and_limited));
    note($sformatf("%s: ctx 0 had at most %0d reads outstanding on at most %0d IDs, %0d underrun beats after the cold frame",
                   name, reads_max, ids_max, underruns));

    // Below the lead floor a context whose reads wait on its IDs counts as
    // limited, so its quads complete with its fill colour.
    if (crowded) begin
      env.checks_done++;
      if (share_lead_low[0] > 200 && share_low_and_limited == 0) begin
        env.check_fail($sformatf("eye 0 was below the lead floor for %0d cycles and ctx 0 was never flagged limited there",
                                 share_lead_low[0]));
      end
    end
    // the sink holds the last four frames
    first = (first > frames_of(0) - 4) ? first : frames_of(0) - 4;
    for (int f = first; f < frames_of(0); f++) begin
      share_check_either(0, f, 8'b0000_0001, 1'b0, name, fill_pixels);
      fill_total += fill_pixels;
    end
    note($sformatf("%s: %0d pixels in ctx 0's fill colour", name, fill_total));
    share_sid = -1;
    mem.set_latency(150, 400);
    block_reset(8, 1'b1);
    iso_clear_reads();
  endtask

  task automatic test_iso_id_share();
    int underruns[2];
    int reads_max[2];
    int ids_max[2];
    watchdog_cycles = 3_000_000;

    share_id_phase(1'b0, underruns[0], reads_max[0], ids_max[0]);
    share_id_phase(1'b1, underruns[1], reads_max[1], ids_max[1]);

    // The load must fit the MSHRs alone and need more than one lendable ID.
    // Contexts that read nothing hold no ID, so beside them ctx 0 keeps the
    // whole lendable share.
    env.checks_done++;
    $display("reads outstanding at most: %0d alone on %0d IDs, %0d beside four idle contexts on %0d IDs",
             reads_max[0], ids_max[0], reads_max[1], ids_max[1]);
    if (underruns[0] != 0) begin
      env.check_fail($sformatf("ctx 0 alone underran by %0d beats, so the load is beyond the MSHRs",
                               underruns[0]));
    end
    if (ids_max[0] <= 2) begin
      env.check_fail("ctx 0 alone used no more than two IDs, so the case is void");
    end
    env.checks_done++;
    if (ids_max[1] <= 2) begin
      env.check_fail($sformatf("ctx 0 used at most %0d IDs beside four idle contexts, which hold none",
                               ids_max[1]));
    end
    env.checks_done++;
    $display("output 0: %0d underrun beats after the cold frame beside four idle contexts (bound 0)",
             underruns[1]);
    if (underruns[1] != 0) begin
      env.check_fail($sformatf("output 0 sent %0d underrun beats beside four idle contexts",
                               underruns[1]));
    end
  endtask

  // Count the banks that the first lookup pass of each slot of one layer
  // touches, from the model's taps. A pass takes one line per bank, so a
  // slot whose taps lie in more than eight banks misses more than eight
  // times in its first pass when the cache is cold.
  function automatic void share_pass_banks(input ref_eye_t cfg, input int layer, output int most,
                                           output int over_eight, output int slots);
    ref_layer_t l = cfg.layer[layer];
    most = 0;
    over_eight = 0;
    slots = 0;
    for (int qy = 0; qy < cfg.height / 2; qy++) begin
      for (int qx = 0; qx < cfg.width / 2; qx++) begin
        bit [15:0] banks = '0;
        int count = 0;
        for (int p = 0; p < 4; p++) begin
          int tx = 2 * (2 * qx + p % 2) + 1;
          int ty = 2 * (2 * qy + p / 2) + 1;
          for (int c = 0; c < 3; c++) begin
            bit border;
            int u;
            int v;
            int i0;
            int j0;
            int weight[4];
            slr_ref_pkg::sample_uv(cfg, layer, tx, ty, c, border, u, v);
            if (border) begin
              continue;
            end
            slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
            for (int t = 0; t < 4; t++) begin
              int i = i0 + t % 2;
              int j = j0 + t / 2;
              if (i >= 0 && i < l.width && j >= 0 && j < l.height) begin
                banks[((i >> 3) & 3) * 4 + ((j >> 1) & 3)] = 1'b1;
              end
            end
          end
        end
        for (int b = 0; b < 16; b++) begin
          count += banks[b];
        end
        slots++;
        if (count > most) begin
          most = count;
        end
        if (count > 8) begin
          over_eight++;
        end
      end
    end
  endfunction

  // Count the lines of one frame of a layer in each bank and set, from the
  // model's taps and the set rule of the specification. The surface key
  // only permutes the sets of a bank, so it is taken as zero.
  function automatic int share_set_load(input ref_eye_t cfg, input int layer, output int lines);
    bit seen[longint];
    int per_set[int];
    int most = 0;
    ref_layer_t l = cfg.layer[layer];
    for (int y = 0; y < cfg.height; y++) begin
      for (int x = 0; x < cfg.width; x++) begin
        for (int c = 0; c < 3; c++) begin
          bit border;
          int u;
          int v;
          int i0;
          int j0;
          int weight[4];
          slr_ref_pkg::sample_uv(cfg, layer, 2 * x + 1, 2 * y + 1, c, border, u, v);
          if (border) begin
            continue;
          end
          slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
          for (int t = 0; t < 4; t++) begin
            int i = i0 + t % 2;
            int j = j0 + t / 2;
            if (i >= 0 && i < l.width && j >= 0 && j < l.height) begin
              seen[(longint'(j >> 1) << 20) | longint'(i >> 3)] = 1'b1;
            end
          end
        end
      end
    end
    lines = seen.num();
    foreach (seen[key]) begin
      bit [10:0] tx = 11'(key & 20'hFFFFF);
      bit [10:0] ty = 11'(key >> 20);
      bit [3:0] bank = {tx[1:0], ty[1:0]};
      bit [3:0] set = tx[5:2] ^ {tx[7:6], ty[3:2]} ^ {ty[5] ^ ty[4], ty[4], ty[7:6]} ^
                      {ty[9:8], tx[8], ty[10]};
      int index = 16 * int'(bank) + int'(set);
      per_set[index] = per_set.exists(index) ? per_set[index] + 1 : 1;
      if (per_set[index] > most) begin
        most = per_set[index];
      end
    end
    return most;
  endfunction

  // A mesh layer with channel offsets of 6 pixels under a 4x minification
  // spreads the twelve samples of a slot over more than eight banks. The
  // context has two ways, so pins left on its lines soon leave a set with
  // no way to replace. Afterwards the pose moves to a region that fits the
  // ways, which must then read nothing, and a context reset must end.
  task automatic test_iso_many_misses();
    hmat_t h;
    real scale[3] = '{1.0, 1.0, 1.0};
    real dx[3] = '{6.0, 0.0, -6.0};
    real dy[3] = '{-4.5, 0.0, 4.5};
    int most;
    int over_eight;
    int slots;
    int reads;
    logic [31:0] data;
    bit seen;
    bit done;
    localparam int FRAMES = 6;
    localparam bit [7:0] SID = 8'h7D;
    watchdog_cycles = 3_000_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(50, 100, 150));
    env.fill_texture(RGBA8, SHARE_TEX, 2048, 512, 320, 1);
    mesh_barrel(SHARE_MESH, 64, 64, 0.0, scale, dx, dy);
    ctx_open(0, .ways(8'b0000_0011), .sid(SID), .prot(NONSECURE), .out_cap(128),
             .mshr_cap(128), .fill(SHARE_FILL[0]));
    env.reg_write(env.caddr(0, C_IRQ_ENABLE), 32'h4);
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(SHARE_TEX), .pitch(2048), .w(512),
               .h(320), .mesh(SHARE_MESH), .warp(MESH), .border(32'hFF80_4020));
    make_homography(h, 11.0, 4.0, 32.0, 32.0, 256.0, 160.0);
    pose_write(.eye(LEFT), .h(h));
    mem.set_latency(40, 120);
    sink_timing(173, 600, 3000);

    // the case needs slots of more than eight misses in one pass
    share_pass_banks(env.shadow_cfg[0], 0, most, over_eight, slots);
    note($sformatf("%0d of %0d slots touch more than eight banks in their first pass, at most %0d",
                   over_eight, slots, most));
    env.checks_done++;
    if (over_eight == 0) begin
      env.check_fail("no slot has more than eight misses in one pass, so the case is void");
    end

    // every frame after the cold one equals the model
    run_frames(1);
    for (int f = 0; f < FRAMES; f++) begin
      iso_run_frames(1, 200_000, done);
      if (!done) begin
        return;
      end
      check_frame(.eye(LEFT), .tol_lsb(TOL));
    end

    // magnify a 32 x 32 texel region, which the two ways hold
    note("pose of a region that fits the ways");
    make_homography(h, 0.0, 0.5, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(SHARE_TEX), .pitch(2048), .w(512),
               .h(320), .warp(HOMOGRAPHY), .border(32'hFF80_4020));
    iso_run_frames(3, 200_000, done);
    if (!done) begin
      return;
    end
    most = share_set_load(env.active_cfg[0], 0, slots);
    note($sformatf("the small region touches %0d lines, at most %0d in one set of a bank", slots,
                   most));
    env.checks_done++;
    if (most > 2) begin
      env.check_fail("the small region puts more lines in one set than the two ways hold");
    end
    reads = int'(env.reads_seen);
    iso_run_frames(1, 200_000, done);
    reads = int'(env.reads_seen) - reads;
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    env.checks_done++;
    note($sformatf("warm frame of the small region: %0d reads (bound 0)", reads));
    if (reads != 0) begin
      env.check_fail($sformatf("a warm frame of at most two lines per set read %0d times, so ways are held by pins",
                               reads));
    end

    // a context reset must drain and end
    note("context reset of ctx 0");
    env.reg_write(env.caddr(0, C_RESET), 32'h1);
    apb_flush();
    iso_wait_irq(0, 100_000, seen);
    env.checks_done++;
    if (!seen) begin
      reg_read(env.caddr(0, C_STATUS), data);
      env.check_fail($sformatf("ctx 0 reset did not end in 100000 cycles, C_STATUS 0x%0h", data));
      return;
    end
    env.reg_write(env.caddr(0, C_IRQ_STATUS), 32'h4);
    iso_run_frames(3, 200_000, done);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // Ctx 5 writes eye 0 back and is reset while its job runs, at a
  // different point of a row pair in each trial. Its next job writes eye 1,
  // whose image must hold no quad of eye 0.
  task automatic test_iso_reset_staged();
    bit seen;
    bit done;
    logic [31:0] data;
    localparam int TRIALS = 6;
    localparam bit [7:0] SID = 8'h7E;
    localparam int PITCH = 256;
    watchdog_cycles = 2_000_000;

    wb_display_setup(64, 64, 1'b1);
    iso_small_timing();
    ctx_open(5, .ways(8'b1100_0000), .sid(SID), .prot(NONSECURE), .best_effort(1'b1),
             .fill(SHARE_FILL[5]));
    env.ring_setup(5, ISO_RING + 40'h5000, 2);
    env.reg_write(env.caddr(5, C_IRQ_ENABLE), 32'h4);
    run_frames(1);

    for (int trial = 0; trial < TRIALS; trial++) begin
      longint unsigned bursts = mem.writes_of_user[SID];
      int mismatches;
      note($sformatf("trial %0d: job of eye 0", trial));

      // guard words in the new image
      for (int y = 0; y <= 64; y++) begin
        for (int x = 0; x < PITCH / 4; x++) begin
          slr_tb_mem_pkg::write32(SHARE_DST_NEW + y * PITCH + 4 * x, WB_GUARD);
        end
      end

      // reset in the middle of the old job
      share_old_mark = 0;
      share_old_after = 0;
      job_submit(5, .kind(WRITEBACK), .dst(SHARE_DST_OLD), .scale(FULL), .eye(LEFT), .fmt(RGBA8),
                 .pitch(PITCH));
      apb_flush();
      while (mem.writes_of_user[SID] < bursts + 8 + 11 * trial) begin
        @(posedge clk);
      end
      wait_cycles(1 + 29 * trial);
      env.reg_write(env.caddr(5, C_RESET), 32'h1);
      apb_flush();
      note($sformatf("trial %0d: C_RESET after %0d bursts", trial, mem.writes_of_user[SID] - bursts));
      iso_wait_irq(5, 100_000, seen);
      env.checks_done++;
      if (!seen) begin
        env.check_fail($sformatf("trial %0d: ctx 5 reset did not end", trial));
        return;
      end
      share_old_mark = longint'(cycle);

      // Ring the next job at once, so that its quads can meet what the
      // reset left staged.
      env.ring_prod[5] = 0;
      job_submit(5, .kind(WRITEBACK), .dst(SHARE_DST_NEW), .scale(FULL), .eye(RIGHT), .fmt(RGBA8),
                 .pitch(PITCH));
      env.reg_write(env.caddr(5, C_IRQ_STATUS), 32'h7);

      // the new job of eye 1 completes with its own pixels only
      iso_wait_job(5, 1, 200_000, done);
      env.checks_done++;
      if (!done) begin
        reg_read(env.caddr(5, C_STATUS), data);
        env.check_fail($sformatf("trial %0d: the job after the reset did not complete, C_STATUS 0x%0h",
                                 trial, data));
        return;
      end
      mismatches = env.check_wb_image($sformatf("trial %0d image of eye 1", trial),
                                      env.active_cfg[1], 0, RGBA8, 5, SHARE_DST_NEW, PITCH,
                                      WB_GUARD);
      if (mismatches != 0) begin
        int unsigned old_words[];
        int unsigned new_words[];
        bit prot[];
        int from_old = 0;
        env.render_wb(env.active_cfg[0], 0, RGBA8, 5, old_words, prot);
        env.render_wb(env.active_cfg[1], 0, RGBA8, 5, new_words, prot);
        for (int y = 0; y < 64; y++) begin
          for (int x = 0; x < 64; x++) begin
            int unsigned word = slr_tb_mem_pkg::read32(SHARE_DST_NEW + y * PITCH + 4 * x);
            if (word != new_words[y * 64 + x] && word == old_words[y * 64 + x]) begin
              from_old++;
            end
          end
        end
        note($sformatf("trial %0d: %0d pixels of the new image are eye 0 pixels of the old job",
                       trial, from_old));
      end
      env.checks_done++;
      if (share_old_after != 0) begin
        env.check_fail($sformatf("trial %0d: %0d write bursts to the old job's image after RESET_DONE",
                                 trial, share_old_after));
      end
    end
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));
  endtask

  // Ctx 4 runs a writeback job of eye 0 whose write responses are held and
  // whose watchdog is off, so the job keeps its capture. Meanwhile ctx 0
  // rebinds its layer between two buffers 40 times, stepping the slot's key
  // past its 32 values.
  task automatic test_iso_held_capture();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned pix_a[];
    int unsigned pix_b[];
    bit prot_a[];
    bit prot_b[];
    longint unsigned taken;
    longint unsigned asked;
    longint unsigned slowest = 0;
    logic [31:0] data;
    int f0;
    localparam int REBINDS = 40;
    localparam int COMMIT_LIMIT = 40_000;
    localparam bit [7:0] SID = 8'h7F;
    watchdog_cycles = 2_500_000;

    panel_setup(32, 32);
    iso_small_timing();
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, ISO_TEX_A, 256, 48, 48, 0);
    env.fill_texture(RGBA8, ISO_TEX_B, 256, 48, 48, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .base(ISO_TEX_A), .pitch(256), .w(48), .h(48));
    make_homography(h, 6.0, 1.1, 16.0, 16.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h));
    cfg = env.active_cfg[0];
    env.render(0, cfg, pix_a, prot_a);
    cfg.layer[0].base = ISO_TEX_B;
    env.render(0, cfg, pix_b, prot_b);

    // the held job
    ctx_open(4, .ways(8'b1111_0000), .sid(SID), .prot(NONSECURE), .best_effort(1'b1));
    env.ring_setup(4, ISO_RING + 40'h4000, 2);
    slr_tb_mem_pkg::add_hold_range(SHARE_DST_HELD, SHARE_DST_HELD + 40'h10_0000 - 1);
    run_frames(1);
    job_submit(4, .kind(WRITEBACK), .dst(SHARE_DST_HELD), .scale(FULL), .eye(LEFT), .fmt(RGBA8));
    apb_flush();
    while (mem.writes_of_user[SID] < 32 && frames_of(0) < 20) begin
      @(posedge clk);
    end
    note($sformatf("held job: %0d write bursts, %0d responses held", mem.writes_of_user[SID],
                   mem.pending_write_responses()));
    env.checks_done++;
    if (mem.writes_of_user[SID] == 0) begin
      env.check_fail("the held job wrote nothing, so it holds no capture");
    end

    // Rebind alternately. Each commit must be taken within a few frames and
    // the frame after it must show the new buffer.
    for (int n = 0; n < REBINDS; n++) begin
      bit to_b = (n % 2 == 0);
      int match;
      layer_bind(0, .eye(LEFT), .layer(0), .base(to_b ? ISO_TEX_B : ISO_TEX_A), .pitch(256),
                 .w(48), .h(48), .commit(1'b0));
      iso_commit(0, LEFT);
      apb_flush();
      asked = cycle;
      iso_wait_commit(0, LEFT, COMMIT_LIMIT, taken);
      if (taken - asked > slowest) begin
        slowest = taken - asked;
      end
      reg_read(env.caddr(0, C_BIND_COMMIT), data);
      if (data[0]) begin
        env.check_fail($sformatf("rebind %0d: the binding commit froze with the held job running",
                                 n));
        break;
      end
      f0 = frames_of(0);
      iso_wait_frames(0, f0 + 2);
      if (to_b) begin
        match = iso_match(0, f0 + 1, pix_b, prot_b);
      end else begin
        match = iso_match(0, f0 + 1, pix_a, prot_a);
      end
      env.checks_done++;
      if (match != 0) begin
        env.check_fail($sformatf("rebind %0d to buffer %s: frame %0d is %0d pixels off", n,
                                 to_b ? "B" : "A", f0 + 1, match));
        break;
      end
      if (n % 8 == 7) begin
        note($sformatf("%0d rebinds taken, slowest commit %0d cycles", n + 1, slowest));
      end
    end

    // the held job is still running and has completed nothing
    iso_expect(env.caddr(4, C_STATUS), 32'h9, 32'hF, "ctx 4 C_STATUS with its responses held");
    iso_expect(env.caddr(4, C_RING_CONS), 32'h0, 32'hFFFF, "ctx 4 C_RING_CONS");
    note($sformatf("slowest binding commit %0d cycles", slowest));
  endtask

  // ---------------------------------------------------------------------------
  // dispatch

task automatic run_iso_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_iso_owner": test_iso_owner();
    "top_iso_surface_keys": test_iso_surface_keys();
    "top_iso_watchdog": test_iso_watchdog();
    "top_iso_desc_err": test_iso_desc_err();
    "top_iso_ctx_reset": test_iso_ctx_reset();
    "top_iso_underrun_recover": test_iso_underrun_recover();
    "top_iso_block_reset": test_iso_block_reset();
    "top_iso_irq": test_iso_irq();
    "top_iso_mshr_reserve": test_iso_mshr_reserve();
    "top_iso_id_share": test_iso_id_share();
    "top_iso_many_misses": test_iso_many_misses();
    "top_iso_reset_staged": test_iso_reset_staged();
    "top_iso_held_capture": test_iso_held_capture();
    default: found = 1'b0;
  endcase
endtask
