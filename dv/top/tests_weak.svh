// Known-weakness tests

  localparam longint unsigned WEAK_RINGS = 40'h71_0000_0000;
  localparam longint unsigned WEAK_DST = 40'h91_0000_0000;
  localparam longint unsigned WEAK_MIN_TEX = 40'h85_0000_0000;
  localparam longint unsigned WEAK_MESH_TEX1 = 40'h85_1000_0000;
  localparam longint unsigned WEAK_MESH_TEX2 = 40'h85_2000_0000;
  localparam longint unsigned WEAK_MESH1 = 40'h81_0040_0000;
  localparam longint unsigned WEAK_MESH2 = 40'h81_0050_0000;
  localparam int WEAK_PANEL = 64;
  localparam int WEAK_JOBS = 64;
  localparam int WEAK_RING_LOG2 = 6;
  localparam real WEAK_MOVE_BOUND = 0.05;

  // ---------------------------------------------------------------------------
  // write and read monitors

  int        weak_aw_sid[16][$];
  int        weak_open[256] = '{default: 0};
  int        weak_open_max[256] = '{default: 0};
  bit [15:0] weak_awids[256] = '{default: '0};
  longint    weak_rd_bytes[256] = '{default: 0};
  logic [7:0] weak_irq_r = '0;
  longint    weak_irq_rise[8] = '{default: -1};
  int        weak_aw_after_halt[8] = '{default: 0};

  always @(posedge clk) begin
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        weak_aw_sid[i].delete();
      end
      for (int s = 0; s < 256; s++) begin
        weak_open[s] = 0;
      end
      weak_irq_r <= '0;
    end else begin
      if (awvalid && awready) begin
        weak_aw_sid[awid].push_back(int'(awuser));
        weak_awids[awuser][awid] = 1'b1;
        weak_open[awuser]++;
        if (weak_open[awuser] > weak_open_max[awuser]) begin
          weak_open_max[awuser] = weak_open[awuser];
        end
      end
      if (bvalid && bready && weak_aw_sid[bid].size() != 0) begin
        weak_open[weak_aw_sid[bid].pop_front()]--;
      end
      for (int c = 0; c < 8; c++) begin
        if (awvalid && awready && env.ctx_is_open[c] && int'(awuser) == env.ctx_sid[c] &&
            weak_irq_rise[c] >= 0 && longint'(cycle) > weak_irq_rise[c] + 1) begin
          weak_aw_after_halt[c]++;
        end
      end
      if (arvalid && arready) begin
        weak_rd_bytes[aruser] += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
      end
      for (int c = 0; c < 8; c++) begin
        if (ctx_irq[c] && !weak_irq_r[c] && weak_irq_rise[c] < 0) begin
          weak_irq_rise[c] = longint'(cycle);
        end
      end
      weak_irq_r <= ctx_irq;
    end
  end

  function automatic string weak_id_list(input int sid);
    string ids = "";
    for (int i = 0; i < 16; i++) begin
      if (weak_awids[sid][i]) begin
        ids = {ids, (ids == "") ? "" : " ", $sformatf("%0d", i)};
      end
    end
    return (ids == "") ? "none" : ids;
  endfunction

  // ---------------------------------------------------------------------------
  // writeback contexts

  function automatic longint unsigned weak_dst(input int ctx);
    return WEAK_DST + longint'(ctx) * 40'h0100_0000;
  endfunction

  function automatic int weak_pitch(input eye_e eye, input scale_e scale);
    return ((4 * (env.shadow_cfg[eye].width >> scale) + 63) / 64) * 64;
  endfunction

  // Open a best-effort context and stock its ring with jobs of one eye and
  // scale, all to one destination, without ringing the doorbell.
  task automatic weak_wb_ctx(input int ctx, input bit [7:0] sid, input eye_e eye,
                             input scale_e scale, input int jobs = WEAK_JOBS,
                             input int rate = 0, input int depth = 4096,
                             input int watchdog_us = 0);
    int width = env.shadow_cfg[eye].width >> scale;
    int height = env.shadow_cfg[eye].height >> scale;
    int pitch = weak_pitch(eye, scale);
    longint unsigned dst = weak_dst(ctx);
    int unsigned words[];
    bit prot[];

    ctx_open(ctx, .weight(1), .ways(8'b1100_0000), .rd_bytes_per_us(rate), .sid(sid),
             .prot(NONSECURE), .best_effort(1'b1), .depth(depth), .out_cap(16), .mshr_cap(16),
             .watchdog_us(watchdog_us));
    env.ring_setup(ctx, WEAK_RINGS + longint'(ctx) * 40'h1_0000, WEAK_RING_LOG2);
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h2);

    // guard words around the image, and its protected flags for the write check
    for (int y = 0; y <= wb_tile_rows(height); y++) begin
      for (int x = 0; x < pitch / 4; x++) begin
        slr_tb_mem_pkg::write32(dst + longint'(y) * pitch + 4 * x, WB_GUARD);
      end
    end
    env.render_wb(env.active_cfg[eye], scale, RGBA8, ctx, words, prot);
    env.wb_watch(dst, pitch, width, height, RGBA8, prot);

    for (int j = 0; j < jobs; j++) begin
      job_submit(ctx, .kind(WRITEBACK), .dst(dst), .scale(scale), .eye(eye), .fmt(RGBA8),
                 .pitch(pitch), .tag(j), .doorbell(1'b0));
    end
    env.wr_ranges[env.wr_ranges.size() - 1].hi = dst + longint'(pitch) * wb_tile_rows(height) - 1;
  endtask

  task automatic weak_doorbell(input int ctx);
    env.reg_write(env.caddr(ctx, C_RING_PROD), 32'(env.ring_prod[ctx]));
  endtask

  // Check a context that must carry on: open, not halted, no fault, jobs
  // done, and its image equal to the model.
  task automatic weak_check_running(input int ctx, input eye_e eye, input scale_e scale,
                                    input string what, output int jobs_done);
    logic [31:0] status;
    logic [31:0] code;
    logic [31:0] cons;
    reg_read(env.caddr(ctx, C_STATUS), status);
    reg_read(env.caddr(ctx, C_FAULT_CODE), code);
    reg_read(env.caddr(ctx, C_RING_CONS), cons);
    jobs_done = int'(cons[15:0]);
    note($sformatf("%s: C_STATUS 0x%0h, C_FAULT_CODE 0x%0h, %0d of %0d jobs done", what, status,
                   code, jobs_done, env.ring_prod[ctx]));
    env.checks_done++;
    if (status[CSTAT_HALTED] || code[3:0] != 4'h0) begin
      env.check_fail($sformatf("%s halted or faulted (C_STATUS 0x%0h, code %0d)", what, status,
                               code[3:0]));
    end
    if (jobs_done >= env.ring_prod[ctx]) begin
      env.check_fail($sformatf("%s ran out of jobs, so it was not busy through the window", what));
    end
    if (jobs_done == 0) begin
      env.check_fail($sformatf("%s completed no job", what));
    end else begin
      void'(env.check_wb_image(what, env.active_cfg[eye], scale, RGBA8, ctx, weak_dst(ctx),
                               weak_pitch(eye, scale), WB_GUARD));
    end
  endtask

  // Reset the block together with the memory, so that nothing owed before
  // the reset is answered after it.
  task automatic weak_phase_end();
    slr_tb_mem_pkg::release_holds();
    slr_tb_mem_pkg::write_delay_ranges.delete();
    block_reset(8, 1'b1);
    for (int c = 0; c < 8; c++) begin
      weak_irq_rise[c] = -1;
      weak_aw_after_halt[c] = 0;
    end
  endtask

  // Compare the write bursts of one context between two runs.
  function automatic void weak_move(input string what, input longint unsigned without,
                                    input longint unsigned with_other);
    real move = (without == 0) ? -1.0 : (real'(with_other) - real'(without)) / real'(without);
    env.checks_done++;
    $display("%s: %0d write bursts alone and %0d beside it, moved %0.2f%% (bound 5%%)", what,
             without, with_other, 100.0 * move);
    if (without == 0) begin
      env.check_fail($sformatf("%s wrote nothing in the run alone", what));
    end else if (move > WEAK_MOVE_BOUND || move < -WEAK_MOVE_BOUND) begin
      env.target_miss("be_share", $sformatf("%s: write bursts moved by %0.2f%%", what, 100.0 * move));
    end
  endfunction

  function automatic void weak_underruns(input string what, input int beats);
    env.checks_done++;
    $display("%s: %0d underrun beats in the window (bound 0)", what, beats);
    if (beats != 0) begin
      env.target_miss("underrun", $sformatf("%s: %0d underrun beats in the window", what, beats));
    end
  endfunction

  function automatic int weak_fill_now();
    return int'(sink0.underrun_beats + sink1.underrun_beats);
  endfunction

  // ---------------------------------------------------------------------------
  // held write responses

  localparam int HOLD_WINDOW = 60_000;
  localparam int HOLD_WD_US = 30;
  localparam int HOLD_RELEASE_WAIT = 120_000;
  localparam int WB_WRITE_CAP = 64;
  localparam bit [7:0] HOLD_SID[3] = '{8'h72, 8'h73, 8'h74};
  localparam int HOLD_NONE = 0;
  localparam int HOLD_WATCHDOG = 1;
  localparam int HOLD_RELEASE = 2;

  // Check the held context at the end of the window. It stops at its write
  // cap with every burst still owed a response.
  task automatic weak_held_cap(input longint unsigned bursts);
    env.checks_done++;
    note($sformatf("ctx 4: %0d write bursts, at most %0d responses outstanding, AWID %s (write cap %0d)",
                   bursts, weak_open_max[HOLD_SID[2]], weak_id_list(HOLD_SID[2]), WB_WRITE_CAP));
    if (bursts == 0) begin
      env.check_fail("the held context wrote nothing, so no response was held");
    end
    if (bursts != WB_WRITE_CAP || weak_open_max[HOLD_SID[2]] != WB_WRITE_CAP) begin
      env.check_fail($sformatf("ctx 4 issued %0d bursts with at most %0d responses outstanding, the write cap is %0d",
                               bursts, weak_open_max[HOLD_SID[2]], WB_WRITE_CAP));
    end
  endtask

  // Contexts 2 and 3 write jobs of eye 0 and eye 1. With a held context,
  // context 4 writes jobs of eye 0 to a destination whose write responses
  // stay in memory for the whole window, four times its job watchdog when it
  // has one. Without a watchdog the responses are released after the window
  // and its job must go on to complete.
  task automatic weak_hold_phase(input int mode, output longint unsigned bursts[3],
                                 output int underruns);
    longint unsigned start_bursts[3];
    longint unsigned start;
    int start_fill;
    int jobs_done;
    int last_fill;
    bit held = (mode != HOLD_NONE);
    string name = (mode == HOLD_WATCHDOG) ? "with the held context" :
                  (mode == HOLD_RELEASE) ? "with the held context and no watchdog" : "without it";

    note($sformatf("phase %s", name));
    wb_display_setup(WEAK_PANEL, WEAK_PANEL, 1'b1);
    weak_wb_ctx(2, HOLD_SID[0], LEFT, FULL);
    weak_wb_ctx(3, HOLD_SID[1], RIGHT, FULL);
    if (held) begin
      weak_wb_ctx(4, HOLD_SID[2], LEFT, FULL,
                  .watchdog_us(mode == HOLD_WATCHDOG ? HOLD_WD_US : 0));
      slr_tb_mem_pkg::add_hold_range(weak_dst(4), weak_dst(4) + 40'h10_0000 - 1);
    end
    run_frames(1);

    // start every context together and count over the window
    for (int c = 2; c <= (held ? 4 : 3); c++) begin
      weak_doorbell(c);
    end
    apb_flush();
    start = cycle;
    start_fill = weak_fill_now();
    last_fill = start_fill;
    for (int k = 0; k < 3; k++) begin
      start_bursts[k] = mem.writes_of_user[HOLD_SID[k]];
    end
    while (cycle - start < HOLD_WINDOW) begin
      wait_cycles(2_000);
      if (weak_fill_now() != last_fill) begin
        note($sformatf("%0d underrun beats in the last 2000 cycles, ctx 4 %s", weak_fill_now() -
                       last_fill, weak_irq_rise[4] < 0 ? "running" : "halted"));
        last_fill = weak_fill_now();
      end
    end
    for (int k = 0; k < 3; k++) begin
      bursts[k] = mem.writes_of_user[HOLD_SID[k]] - start_bursts[k];
    end
    underruns = weak_fill_now() - start_fill;
    note($sformatf("%s: window of %0d cycles, bursts %0d %0d %0d, %0d underrun beats", name,
                   cycle - start, bursts[0], bursts[1], bursts[2], underruns));

    // the held context halts on its job watchdog and completes nothing
    if (mode == HOLD_WATCHDOG) begin
      logic [31:0] lo;
      logic [31:0] hi;
      longint unsigned halt_delay = longint'(weak_irq_rise[4]) - longint'(start);
      weak_held_cap(bursts[2]);
      env.checks_done++;
      if (weak_irq_rise[4] < 0) begin
        env.check_fail("ctx 4 raised no fault interrupt with its write responses held");
      end else begin
        note($sformatf("ctx 4 fault interrupt %0d cycles after the doorbells (watchdog %0d cycles)",
                       halt_delay, HOLD_WD_US * 450 + 1));
      end
      iso_expect(env.caddr(4, C_STATUS), 32'h3, 32'h3, "ctx 4 C_STATUS");
      iso_expect(env.caddr(4, C_FAULT_CODE), 32'(FAULT_WD_JOB), 32'hF, "ctx 4 C_FAULT_CODE");
      iso_expect(env.caddr(4, C_RING_CONS), 32'h0, 32'hFFFF, "ctx 4 C_RING_CONS");
      if (weak_aw_after_halt[4] != 0) begin
        env.check_fail($sformatf("ctx 4 issued %0d write addresses after its halt",
                                 weak_aw_after_halt[4]));
      end
      reg_read(env.caddr(4, C_FAULT_ADDR_LO), lo);
      reg_read(env.caddr(4, C_FAULT_ADDR_HI), hi);
      env.checks_done++;
      if (lo != 0 || hi[7:0] != 0) begin
        env.check_fail($sformatf("ctx 4 fault address 0x%02h%08h, a watchdog fault records 0",
                                 hi[7:0], lo));
      end
    end

    // without a watchdog the held job waits at its cap, still running
    if (mode == HOLD_RELEASE) begin
      weak_held_cap(bursts[2]);
      iso_expect(env.caddr(4, C_STATUS), 32'h9, 32'hF, "ctx 4 C_STATUS while held");
      iso_expect(env.caddr(4, C_FAULT_CODE), 32'h0, 32'hF, "ctx 4 C_FAULT_CODE while held");
      iso_expect(env.caddr(4, C_RING_CONS), 32'h0, 32'hFFFF, "ctx 4 C_RING_CONS while held");
    end

    // the others carry on and their images match the model
    weak_check_running(2, LEFT, FULL, "ctx 2", jobs_done);
    weak_check_running(3, RIGHT, FULL, "ctx 3", jobs_done);
    check_frame(.eye(LEFT), .tol_lsb(TOL), .fill_tag("underrun"));
    check_frame(.eye(RIGHT), .tol_lsb(TOL), .fill_tag("underrun"));

    // release the responses and let the held job finish
    if (mode == HOLD_RELEASE) begin
      logic [31:0] cons;
      longint unsigned released = cycle;
      slr_tb_mem_pkg::release_holds();
      note("ctx 4 write responses released");
      do begin
        wait_cycles(1_000);
        reg_read(env.caddr(4, C_RING_CONS), cons);
      end while (cons[15:0] == 0 && cycle - released < HOLD_RELEASE_WAIT);
      note($sformatf("ctx 4 completed its first job %0d cycles after the release, %0d bursts since",
                     cycle - released, mem.writes_of_user[HOLD_SID[2]] - start_bursts[2] - bursts[2]));
      weak_check_running(4, LEFT, FULL, "ctx 4 after the release", jobs_done);
      weak_underruns("after the release", weak_fill_now() - start_fill - underruns);
    end
    weak_phase_end();
  endtask

  task automatic test_weak_bresp_hold();
    longint unsigned alone[3];
    longint unsigned beside[3];
    int underruns_alone;
    int underruns_beside;
    watchdog_cycles = 600_000;

    weak_hold_phase(HOLD_NONE, alone, underruns_alone);
    weak_hold_phase(HOLD_WATCHDOG, beside, underruns_beside);
    weak_move("ctx 2 (eye 0 jobs) and the held ctx 4", alone[0], beside[0]);
    weak_move("ctx 3 (eye 1 jobs) and the held ctx 4", alone[1], beside[1]);
    weak_underruns("without the held context", underruns_alone);
    weak_underruns("with the held context", underruns_beside);
  endtask

  task automatic test_wb_hold_release();
    longint unsigned alone[3];
    longint unsigned beside[3];
    int underruns_alone;
    int underruns_beside;
    watchdog_cycles = 800_000;

    weak_hold_phase(HOLD_NONE, alone, underruns_alone);
    weak_hold_phase(HOLD_RELEASE, beside, underruns_beside);
    weak_move("ctx 2 (eye 0 jobs) and the held ctx 4", alone[0], beside[0]);
    weak_move("ctx 3 (eye 1 jobs) and the held ctx 4", alone[1], beside[1]);
    weak_underruns("without the held context", underruns_alone);
    weak_underruns("with the held context", underruns_beside);
  endtask

  // ---------------------------------------------------------------------------
  // slow write responses of one context

  localparam int SLOW_WINDOW = 60_000;
  localparam int SLOW_DELAY = 12_000;
  localparam bit [7:0] SLOW_SID = 8'h75;
  localparam bit [7:0] SHARE_SID = 8'h76;

  // Context 6 writes jobs of eye 0. Beside it, context 5 writes jobs of eye 1
  // whose write responses come 12,000 cycles late, so it keeps many
  // responses outstanding while taking few slots.
  task automatic weak_slow_phase(input bit slow, output longint unsigned bursts[2],
                                 output int underruns);
    longint unsigned start_bursts[2];
    longint unsigned start;
    int start_fill;
    int jobs_done;
    string name = slow ? "with the slow context" : "without it";

    note($sformatf("phase %s", name));
    wb_display_setup(WEAK_PANEL, WEAK_PANEL, 1'b1);
    weak_wb_ctx(6, SHARE_SID, LEFT, FULL);
    if (slow) begin
      weak_wb_ctx(5, SLOW_SID, RIGHT, FULL);
      slr_tb_mem_pkg::add_write_delay(weak_dst(5), weak_dst(5) + 40'h10_0000 - 1, SLOW_DELAY);
    end
    run_frames(1);

    weak_doorbell(6);
    if (slow) begin
      weak_doorbell(5);
    end
    apb_flush();
    start = cycle;
    start_fill = weak_fill_now();
    start_bursts[0] = mem.writes_of_user[SHARE_SID];
    start_bursts[1] = mem.writes_of_user[SLOW_SID];
    for (int step = 0; step < SLOW_WINDOW / 10_000; step++) begin
      wait_cycles(10_000);
      note($sformatf("%0d cycles: ctx 6 %0d bursts, ctx 5 %0d bursts with %0d responses outstanding",
                     cycle - start, mem.writes_of_user[SHARE_SID] - start_bursts[0],
                     mem.writes_of_user[SLOW_SID] - start_bursts[1], weak_open[SLOW_SID]));
    end
    bursts[0] = mem.writes_of_user[SHARE_SID] - start_bursts[0];
    bursts[1] = mem.writes_of_user[SLOW_SID] - start_bursts[1];
    underruns = weak_fill_now() - start_fill;
    note($sformatf("%s: window of %0d cycles, ctx 6 %0d bursts, ctx 5 %0d bursts, %0d underrun beats",
                   name, cycle - start, bursts[0], bursts[1], underruns));

    if (slow) begin
      note($sformatf("ctx 5: at most %0d write responses outstanding, AWID %s; ctx 6: at most %0d, AWID %s",
                     weak_open_max[SLOW_SID], weak_id_list(SLOW_SID), weak_open_max[SHARE_SID],
                     weak_id_list(SHARE_SID)));
      env.checks_done++;
      if (weak_open_max[SLOW_SID] < 2) begin
        env.check_fail("the slow context never had two write responses outstanding");
      end
      if (weak_open_max[SLOW_SID] > WB_WRITE_CAP) begin
        env.check_fail($sformatf("ctx 5 had %0d write responses outstanding, the write cap is %0d",
                                 weak_open_max[SLOW_SID], WB_WRITE_CAP));
      end
    end
    weak_check_running(6, LEFT, FULL, "ctx 6", jobs_done);
    check_frame(.eye(LEFT), .tol_lsb(TOL), .fill_tag("underrun"));
    check_frame(.eye(RIGHT), .tol_lsb(TOL), .fill_tag("underrun"));
    weak_phase_end();
  endtask

  task automatic test_weak_wq_share();
    longint unsigned alone[2];
    longint unsigned beside[2];
    int underruns_alone;
    int underruns_beside;
    watchdog_cycles = 600_000;

    weak_slow_phase(1'b0, alone, underruns_alone);
    weak_slow_phase(1'b1, beside, underruns_beside);
    weak_move("ctx 6 and the slow ctx 5", alone[0], beside[0]);
    weak_underruns("without the slow context", underruns_alone);
    weak_underruns("with the slow context", underruns_beside);
  endtask

  // ---------------------------------------------------------------------------
  // throttled best-effort context with multi-pass quads

  localparam int LOCK_WINDOW = 60_000;
  localparam int LOCK_RATE = 64;
  localparam int LOCK_DEPTH = 128;
  localparam bit [7:0] LOCK_SID = 8'h75;
  localparam bit [7:0] OTHER_SID = 8'h76;

  // Estimate the lookup passes of each writeback quad: every tap inside the
  // layer names a line, and a pass takes at most one line per bank.
  function automatic void weak_passes(input ref_layer_t layer, input int width, input int height,
                                      input int scale, output int most, output int multi,
                                      output int quads);
    most = 0;
    multi = 0;
    quads = 0;
    for (int qy = 0; qy < (height >> scale) / 2; qy++) begin
      for (int qx = 0; qx < (width >> scale) / 2; qx++) begin
        int tiles[int];
        int per_bank[16];
        int passes = 0;
        tiles.delete();
        for (int b = 0; b < 16; b++) begin
          per_bank[b] = 0;
        end
        for (int p = 0; p < 4; p++) begin
          real px = real'(((2 * (2 * qx + p % 2) + 1) << scale)) / 2.0;
          real py = real'(((2 * (2 * qy + p / 2) + 1) << scale)) / 2.0;
          real hx = layer.h[0] / 16777216.0 * px + layer.h[1] / 16777216.0 * py +
                    layer.h[2] / 65536.0;
          real hy = layer.h[3] / 16777216.0 * px + layer.h[4] / 16777216.0 * py +
                    layer.h[5] / 65536.0;
          real hw = layer.h[6] / 1099511627776.0 * px + layer.h[7] / 1099511627776.0 * py +
                    layer.h[8] / 16777216.0;
          int i0 = $floor(hx / hw - 0.5);
          int j0 = $floor(hy / hw - 0.5);
          for (int t = 0; t < 4; t++) begin
            int i = i0 + t % 2;
            int j = j0 + t / 2;
            if (i >= 0 && i < layer.width && j >= 0 && j < layer.height) begin
              int tx = i >> 3;
              int ty = j >> 1;
              tiles[(ty << 16) | tx] = 1;
            end
          end
        end
        foreach (tiles[key]) begin
          int tx = key & 16'hFFFF;
          int ty = key >> 16;
          int bank = ((tx & 3) << 2) | (ty & 3);
          per_bank[bank]++;
          if (per_bank[bank] > passes) begin
            passes = per_bank[bank];
          end
        end
        quads++;
        if (passes > most) begin
          most = passes;
        end
        if (passes > 1) begin
          multi++;
        end
      end
    end
  endfunction

  // Eye 1 shows a layer at 2x minification. Context 5 writes it back at 1/8
  // scale, so one writeback quad spans 32 texels, through a read bucket of
  // 64 bytes/us. Context 6 writes full-scale jobs of eye 0.
  task automatic weak_lock_phase(input bit throttled, output longint unsigned bursts[2],
                                 output int underruns, output longint unsigned locked_bytes,
                                 output longint unsigned window, output int most_passes);
    hmat_t h;
    longint unsigned start_bursts[2];
    longint unsigned start_bytes;
    longint unsigned start;
    int start_fill;
    int jobs_done;
    string name = throttled ? "with the throttled context" : "without it";

    note($sformatf("phase %s", name));
    wb_display_setup(WEAK_PANEL, WEAK_PANEL, 1'b0);
    env.fill_texture(RGBA8, WEAK_MIN_TEX, 640, 160, 160, 2);
    ctx_open(1, .ways(8'b0011_0000), .sid(8'h61), .prot(NONSECURE), .out_cap(64),
             .mshr_cap(64));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(WEAK_MIN_TEX), .pitch(640),
               .w(160), .h(160), .border(32'h8040_2010));
    make_homography(h, 7.0, 2.0, WEAK_PANEL / 2.0, WEAK_PANEL / 2.0, 80.0, 80.0);
    pose_write(.eye(RIGHT), .h(h), .layer(0));
    weak_wb_ctx(6, OTHER_SID, LEFT, FULL);
    if (throttled) begin
      weak_wb_ctx(5, LOCK_SID, RIGHT, EIGHTH, .rate(LOCK_RATE), .depth(LOCK_DEPTH));
    end
    run_frames(1);

    weak_doorbell(6);
    if (throttled) begin
      weak_doorbell(5);
    end
    apb_flush();
    start = cycle;
    start_fill = weak_fill_now();
    start_bytes = weak_rd_bytes[LOCK_SID];
    start_bursts[0] = mem.writes_of_user[OTHER_SID];
    start_bursts[1] = mem.writes_of_user[LOCK_SID];
    for (int step = 0; step < LOCK_WINDOW / 10_000; step++) begin
      wait_cycles(10_000);
      note($sformatf("%0d cycles: ctx 6 %0d bursts, ctx 5 %0d bursts and %0d read bytes, %0d underrun beats",
                     cycle - start, mem.writes_of_user[OTHER_SID] - start_bursts[0],
                     mem.writes_of_user[LOCK_SID] - start_bursts[1],
                     weak_rd_bytes[LOCK_SID] - start_bytes, weak_fill_now() - start_fill));
    end
    window = cycle - start;
    bursts[0] = mem.writes_of_user[OTHER_SID] - start_bursts[0];
    bursts[1] = mem.writes_of_user[LOCK_SID] - start_bursts[1];
    locked_bytes = weak_rd_bytes[LOCK_SID] - start_bytes;
    underruns = weak_fill_now() - start_fill;
    note($sformatf("%s: window of %0d cycles, ctx 6 %0d bursts, %0d underrun beats", name, window,
                   bursts[0], underruns));

    // estimate the passes of the throttled context's quads
    most_passes = 0;
    if (throttled) begin
      int multi;
      int quads;
      weak_passes(env.active_cfg[1].layer[0], WEAK_PANEL, WEAK_PANEL, 3, most_passes, multi,
                  quads);
      note($sformatf("ctx 5 writeback quads: %0d of %0d need more than one pass, at most %0d",
                     multi, quads, most_passes));
      note($sformatf("ctx 5: %0d write bursts, %0d read bytes in the window", bursts[1],
                     locked_bytes));
    end

    weak_check_running(6, LEFT, FULL, "ctx 6", jobs_done);
    check_frame(.eye(LEFT), .tol_lsb(TOL), .fill_tag("underrun"));
    check_frame(.eye(RIGHT), .tol_lsb(TOL), .fill_tag("underrun"));
    weak_phase_end();
  endtask

  task automatic test_weak_be_lock();
    longint unsigned alone[2];
    longint unsigned beside[2];
    longint unsigned bytes_alone;
    longint unsigned bytes_beside;
    longint unsigned window_alone;
    longint unsigned window_beside;
    int underruns_alone;
    int underruns_beside;
    int most;
    int unused;
    real microseconds;
    watchdog_cycles = 600_000;

    weak_lock_phase(1'b0, alone, underruns_alone, bytes_alone, window_alone, unused);
    weak_lock_phase(1'b1, beside, underruns_beside, bytes_beside, window_beside, most);

    // the case needs quads of several passes and a context held by its bucket
    microseconds = real'(window_beside) / 450.0;
    env.checks_done++;
    note($sformatf("ctx 5 read %0d bytes in %0.1f us against a bucket of %0d bytes/us and depth %0d, wrote %0d bursts",
                   bytes_beside, microseconds, LOCK_RATE, LOCK_DEPTH, beside[1]));
    if (most < 2) begin
      env.check_fail("no writeback quad of ctx 5 needs a second pass, so the case is void");
    end
    if (bytes_beside == 0) begin
      env.check_fail("ctx 5 read nothing in the window");
    end else if (real'(bytes_beside) > LOCK_RATE * microseconds + LOCK_DEPTH + 64) begin
      env.check_fail($sformatf("ctx 5 read %0d bytes, more than its bucket allows", bytes_beside));
    end

    weak_move("ctx 6 and the throttled ctx 5", alone[0], beside[0]);
    weak_underruns("without the throttled context", underruns_alone);
    weak_underruns("with the throttled context", underruns_beside);
  endtask

  // ---------------------------------------------------------------------------
  // owner change of a mesh-mode layer

  localparam int OWNER_TRIALS = 4;
  localparam int OWNER_LINES[OWNER_TRIALS] = '{6, 18, 30, 42};

  // Classify each quad of a held frame as the old binding, the cleared slot,
  // either or neither, and check that the old binding ends at one quad in
  // issue order. Returns whether the frame holds quads of both.
  function automatic bit weak_split(input int eye, input int frame, input int unsigned old_pix[],
                                    input int unsigned clear_pix[], input string what);
    int unsigned seen[];
    int width = env.active_cfg[eye].width;
    int height = env.active_cfg[eye].height;
    int old_quads = 0;
    int clear_quads = 0;
    int neither = 0;
    int fills = 0;
    int late_old = 0;
    bit cleared_seen = 1'b0;
    bit got = (eye == 0) ? sink0.get_frame(frame, seen) : sink1.get_frame(frame, seen);
    env.checks_done++;
    if (!got) begin
      env.check_fail($sformatf("%s: frame %0d is not held by the sink", what, frame));
      return 1'b0;
    end
    for (int qy = 0; qy < height / 2; qy++) begin
      for (int qx = 0; qx < width / 2; qx++) begin
        bit is_old = 1'b1;
        bit is_clear = 1'b1;
        bit filled = 1'b0;
        for (int p = 0; p < 4; p++) begin
          int i = (2 * qy + p / 2) * width + 2 * qx + p % 2;
          if (seen[i] == env.underrun_color && seen[i ^ 1] == env.underrun_color) begin
            filled = 1'b1;
          end
          is_old &= (seen[i] == old_pix[i]);
          is_clear &= (seen[i] == clear_pix[i]);
        end
        if (filled) begin
          fills++;
        end else if (is_old && !is_clear) begin
          old_quads++;
          if (cleared_seen) begin
            late_old++;
          end
        end else if (is_clear && !is_old) begin
          clear_quads++;
          cleared_seen = 1'b1;
        end else if (!is_old && !is_clear) begin
          neither++;
          if (neither <= 5) begin
            $display("  %s: quad (%0d,%0d) of frame %0d equals neither the old binding nor the cleared slot",
                     what, 2 * qx, 2 * qy, frame);
          end
        end
      end
    end
    note($sformatf("%s: frame %0d has %0d quads of the old binding, %0d of the cleared slot, %0d of neither, %0d filled",
                   what, frame, old_quads, clear_quads, neither, fills));
    if (neither != 0) begin
      env.check_fail($sformatf("%s: %0d quads of frame %0d equal neither the old binding nor the cleared slot",
                               what, neither, frame));
    end
    if (late_old != 0) begin
      env.check_fail($sformatf("%s: %0d quads of the old binding come after a cleared quad", what,
                               late_old));
    end
    if (fills != 0) begin
      env.check_fail($sformatf("%s: %0d filled quads in frame %0d", what, fills, frame));
    end
    return old_quads != 0 && clear_quads != 0;
  endfunction

  // Count pixels of a frame that equal the new binding drawn with the old
  // owner's mesh and differ from the new binding.
  function automatic int weak_old_mesh_pixels(input int frame, input int unsigned new_pix[],
                                              input int unsigned hybrid_pix[]);
    int unsigned seen[];
    int count = 0;
    if (!sink0.get_frame(frame, seen)) begin
      return -1;
    end
    foreach (seen[i]) begin
      if (seen[i] != new_pix[i] && seen[i] == hybrid_pix[i]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Layer 1 of eye 0 is in mesh mode and changes hands between contexts 1
  // and 2 in the middle of a frame, once per trial at a different line. The
  // new owner binds its own texture and mesh at once.
  task automatic test_weak_mesh_owner();
    hmat_t h;
    real scale[3] = '{1.0, 1.0, 1.0};
    real dx[3] = '{4.0, 2.5, 1.0};
    real dy[3] = '{-3.0, -1.5, 0.0};
    int split_frames = 0;
    watchdog_cycles = 800_000;

    panel_setup(WEAK_PANEL, WEAK_PANEL);
    env.bg_color(LEFT, pix_word(60, 30, 90));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, WEAK_MESH_TEX1, 384, 80, 80, 1);
    env.fill_texture(RGBA8, WEAK_MESH_TEX2, 384, 80, 80, 3);
    mesh_reference_barrel(WEAK_MESH1, WEAK_PANEL, WEAK_PANEL);
    mesh_barrel(WEAK_MESH2, WEAK_PANEL, WEAK_PANEL, -0.1, scale, dx, dy);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h40), .prot(NONSECURE), .out_cap(48));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h41), .prot(NONSECURE), .out_cap(48));
    ctx_open(2, .ways(8'b0011_0000), .sid(8'h42), .prot(NONSECURE), .out_cap(48));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80),
               .warp(HOMOGRAPHY));
    make_homography(h, 3.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(WEAK_MESH_TEX1), .pitch(384), .w(80),
               .h(80), .mesh(WEAK_MESH1), .warp(MESH), .border(32'h8020_4060));
    make_homography(h, -5.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(4), .y0(2), .x1(60), .y1(62));
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    for (int trial = 0; trial < OWNER_TRIALS; trial++) begin
      int old_owner = (trial % 2 == 0) ? 1 : 2;
      int new_owner = 3 - old_owner;
      longint unsigned new_tex = (new_owner == 2) ? WEAK_MESH_TEX2 : WEAK_MESH_TEX1;
      longint unsigned new_mesh = (new_owner == 2) ? WEAK_MESH2 : WEAK_MESH1;
      longint unsigned old_mesh = (old_owner == 2) ? WEAK_MESH2 : WEAK_MESH1;
      ref_eye_t cfg;
      int unsigned old_pix[];
      int unsigned clear_pix[];
      int unsigned new_pix[];
      int unsigned hybrid_pix[];
      bit prot[];
      int frame;
      int first_new = -1;
      string classes = "";
      string what = $sformatf("trial %0d (ctx %0d to ctx %0d at line %0d)", trial, old_owner,
                              new_owner, OWNER_LINES[trial]);

      // expected frames of the old binding, the cleared slot and the new binding
      env.render(0, env.active_cfg[0], old_pix, prot);
      cfg = env.active_cfg[0];
      cfg.layer[1] = iso_cleared(cfg.layer[1]);
      env.render(0, cfg, clear_pix, prot);

      // change the owner while the sink scans the given line
      while (!(sink0.line == OWNER_LINES[trial] && iso_mid_frame(0))) begin
        @(posedge clk);
      end
      frame = int'(sink0.frames_started);
      note($sformatf("%s: owner change in line %0d of frame %0d", what, sink0.line, frame));
      iso_set_owner(1, 1'b1, new_owner);
      apb_flush();
      layer_bind(new_owner, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(new_tex), .pitch(384),
                 .w(80), .h(80), .mesh(new_mesh), .warp(MESH), .border(32'h8020_4060));
      env.render(0, env.active_cfg[0], new_pix, prot);
      cfg = env.active_cfg[0];
      cfg.layer[1].mesh_base = old_mesh;
      env.render(0, cfg, hybrid_pix, prot);
      run_frames(3);

      // the frame in flight splits once, then whole frames cleared or new
      split_frames += weak_split(0, frame, old_pix, clear_pix, what);
      for (int f = frame + 1; f < frames_of(0); f++) begin
        int k = mesh_frame_class(0, f, clear_pix, prot, new_pix, prot);
        int from_old = weak_old_mesh_pixels(f, new_pix, hybrid_pix);
        classes = {classes, k == 0 ? "c" : (k == 1 ? "N" : "?")};
        env.checks_done++;
        if (from_old > 0) begin
          env.check_fail($sformatf("%s: %0d pixels of frame %0d show the new binding at the old owner's mesh positions",
                                   what, from_old, f));
        end
        if (k < 0) begin
          env.check_fail($sformatf("%s: frame %0d equals neither the cleared slot nor the new binding",
                                   what, f));
          void'(compare_frame(0, f, new_pix, prot, TOL));
        end else if (k == 1 && first_new < 0) begin
          first_new = f;
        end else if (k == 0 && first_new >= 0) begin
          env.check_fail($sformatf("%s: frame %0d is cleared after the new binding showed", what, f));
        end
      end
      note($sformatf("%s: frames %0d to %0d after the change are %s (c cleared, N new)", what,
                     frame + 1, frames_of(0) - 1, classes));
      if (first_new < 0) begin
        env.check_fail($sformatf("%s: the new owner's binding never showed", what));
      end
      void'(compare_frame(0, frames_of(0) - 1, new_pix, prot, TOL));
    end

    // at least one owner change must fall inside the layer's quads of a frame
    env.checks_done++;
    note($sformatf("%0d of %0d owner changes split a frame between the old binding and the cleared slot",
                   split_frames, OWNER_TRIALS));
    if (split_frames == 0) begin
      env.check_fail("no owner change split a frame, so no quad of the old binding was in flight");
    end
  endtask

  // ---------------------------------------------------------------------------
  // parked best-effort passes beside both eyes

  localparam int PARK_WINDOW = 60_000;
  localparam int PARK_RATE = 64;
  localparam int PARK_DEPTH = 64;
  localparam bit [7:0] PARK_SID = 8'h77;
  localparam longint unsigned PARK_TEX = 40'h85_3000_0000;

  // real-time slots offered at the texel cache input and refused
  bit              park_count_on = 1'b0;
  longint unsigned park_cycles = 0;
  longint unsigned park_rt_refused = 0;
  longint unsigned park_rt_offered = 0;

  always @(posedge clk) begin
    if (rst_n && park_count_on) begin
      park_cycles++;
      if (u_dut.pdiv_valid && !u_dut.pdiv_out.slot.be) begin
        park_rt_offered++;
        if (!u_dut.pdiv_ready) begin
          park_rt_refused++;
        end
      end
    end
  end

  // Eye 1 shows a 512 x 512 layer of ctx 1 minified 8x in the rectangle
  // (16, 16) to (48, 48) over its base layer, at 60 to 120 cycles of read
  // latency and lines of 647 cycles. Ctx 5 writes eye 1 back at
  // full scale through a bucket of 64 bytes/us and 64 bytes of depth, so
  // its quads in the rectangle need two passes and most passes park.
  task automatic weak_park_phase(input bit throttled, output int underruns,
                                 output longint unsigned refused, output longint unsigned offered,
                                 output longint unsigned read_bytes, output int most_passes);
    hmat_t h;
    longint unsigned start;
    longint unsigned start_bytes;
    int start_fill;
    string name = throttled ? "with the throttled context" : "without it";

    note($sformatf("phase %s", name));
    wb_display_setup(WEAK_PANEL, WEAK_PANEL, 1'b1);

    // Give the minified layer the reads it needs alone, so that neither eye
    // underruns without ctx 5.
    sink_timing(173, 600, 3000);
    mem.set_latency(60, 120);
    env.reg_write(env.caddr(1, C_CAP), {16'h0, 8'd96, 8'd192});
    env.ctx_out_cap[1] = 192;
    env.fill_texture(RGBA8, PARK_TEX, 2048, 512, 512, 3);
    layer_bind(1, .eye(RIGHT), .layer(1), .fmt(RGBA8), .base(PARK_TEX), .pitch(2048), .w(512),
               .h(512), .border(32'h8040_2010));
    make_homography(h, 3.0, 8.0, WEAK_PANEL / 2.0, WEAK_PANEL / 2.0, 256.0, 256.0);
    pose_write(.eye(RIGHT), .h(h), .layer(1), .x0(16), .y0(16), .x1(48), .y1(48));
    if (throttled) begin
      weak_wb_ctx(5, PARK_SID, RIGHT, FULL, .rate(PARK_RATE), .depth(PARK_DEPTH));
    end
    run_frames(1);

    if (throttled) begin
      weak_doorbell(5);
    end
    apb_flush();
    start = cycle;
    start_fill = weak_fill_now();
    start_bytes = weak_rd_bytes[PARK_SID];
    park_cycles = 0;
    park_rt_refused = 0;
    park_rt_offered = 0;
    park_count_on = 1'b1;
    for (int step = 0; step < PARK_WINDOW / 10_000; step++) begin
      wait_cycles(10_000);
      note($sformatf("%0d cycles: ctx 5 %0d bursts and %0d read bytes, %0d underrun beats, %0d of %0d real-time slots refused",
                     cycle - start, mem.writes_of_user[PARK_SID], weak_rd_bytes[PARK_SID] -
                     start_bytes, weak_fill_now() - start_fill, park_rt_refused, park_rt_offered));
    end
    park_count_on = 1'b0;
    underruns = weak_fill_now() - start_fill;
    refused = park_rt_refused;
    offered = park_rt_offered;
    read_bytes = weak_rd_bytes[PARK_SID] - start_bytes;

    most_passes = 0;
    if (throttled) begin
      int multi;
      int quads;
      weak_passes(env.active_cfg[1].layer[1], WEAK_PANEL, WEAK_PANEL, 0, most_passes, multi,
                  quads);
      note($sformatf("ctx 5 writeback quads: %0d of %0d need more than one pass, at most %0d",
                     multi, quads, most_passes));
    end
    note($sformatf("%s: window of %0d cycles, %0d underrun beats, %0d of %0d real-time slots refused at the cache",
                   name, park_cycles, underruns, refused, offered));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .fill_tag("underrun"));
    check_frame(.eye(RIGHT), .tol_lsb(TOL), .fill_tag("underrun"));
    mem.set_latency(150, 400);
    weak_phase_end();
  endtask

  task automatic test_weak_be_park();
    int underruns_alone;
    int underruns_beside;
    longint unsigned refused_alone;
    longint unsigned refused_beside;
    longint unsigned offered_alone;
    longint unsigned offered_beside;
    longint unsigned bytes;
    longint unsigned unused;
    int most;
    int none;
    real rate_alone;
    real rate_beside;
    real microseconds = real'(PARK_WINDOW) / 450.0;
    watchdog_cycles = 600_000;

    weak_park_phase(1'b0, underruns_alone, refused_alone, offered_alone, unused, none);
    weak_park_phase(1'b1, underruns_beside, refused_beside, offered_beside, bytes, most);

    // the case needs quads of two passes from a context held by its bucket
    env.checks_done++;
    note($sformatf("ctx 5 read %0d bytes in about %0.1f us against %0d bytes/us and a depth of %0d",
                   bytes, microseconds, PARK_RATE, PARK_DEPTH));
    if (most < 2) begin
      env.check_fail("no writeback quad of ctx 5 needs a second pass, so the case is void");
    end
    if (bytes == 0) begin
      env.check_fail("ctx 5 read nothing in the window");
    end else if (real'(bytes) > PARK_RATE * (microseconds + 20.0) + PARK_DEPTH) begin
      env.check_fail($sformatf("ctx 5 read %0d bytes, more than its bucket allows", bytes));
    end

    // Retries take at most one compare cycle in eight, so real-time slots
    // may be refused in at most an eighth more of their offered cycles.
    rate_alone = (offered_alone == 0) ? 0.0 : real'(refused_alone) / real'(offered_alone);
    rate_beside = (offered_beside == 0) ? 0.0 : real'(refused_beside) / real'(offered_beside);
    env.checks_done++;
    $display("real-time slots refused at the cache input: %0.4f alone, %0.4f beside ctx 5 (bound %0.4f)",
             rate_alone, rate_beside, rate_alone + 0.125);
    if (offered_beside == 0) begin
      env.check_fail("no real-time slot reached the cache in the window");
    end else if (rate_beside > rate_alone + 0.125) begin
      env.target_miss("refused", $sformatf("real-time slots were refused in %0.2f%% of their cycles beside ctx 5, %0.2f%% alone",
                                           100.0 * rate_beside, 100.0 * rate_alone));
    end
    weak_underruns("without the throttled context", underruns_alone);
    weak_underruns("with the throttled context", underruns_beside);
  endtask

  // ---------------------------------------------------------------------------
  // best-effort group left partial beside another context on shared ways

  localparam int PART_WARMUP = 20_000;
  localparam int PART_WINDOW = 60_000;
  localparam int PART_STEP = 1_000;
  localparam int PART_QUEUED = 4;
  localparam int PART_RATE = 3;
  localparam int PART_DEPTH = 84;
  localparam int PART_PASS_OVER = 1024;
  localparam longint unsigned PART_JOB_STRIDE = 40'h1_0000;

  typedef struct {
    int              ctx;
    eye_e            eye;
    scale_e          scale;
    longint unsigned dst;
    int              pitch;
    int              index;
    bit              checked;
  } part_job_t;

  part_job_t       part_jobs[$];
  int              part_submitted[8] = '{default: 0};
  int              part_frame_next[2] = '{0, 0};

  // longest stretch without a write burst of ctx 6, and ctx 5's reads of the held range
  bit              part_gap_on = 1'b0;
  longint unsigned part_last_aw = 0;
  longint unsigned part_last_burst = 0;
  longint unsigned part_gap_max = 0;
  longint unsigned part_hold_lo = 0;
  longint unsigned part_hold_hi = 0;
  int              part_hold_reads = 0;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && awuser == OTHER_SID) begin
      if (part_gap_on && cycle - part_last_aw > part_gap_max) begin
        part_gap_max = cycle - part_last_aw;
      end
      part_last_aw = cycle;
      part_last_burst = cycle;
    end
    if (rst_n && arvalid && arready && aruser == LOCK_SID && araddr >= part_hold_lo &&
        araddr <= part_hold_hi) begin
      part_hold_reads++;
    end
  end

  // Open a best-effort writeback context on ways 6 and 7 with an empty ring.
  task automatic part_ctx(input int ctx, input bit [7:0] sid, input int rate, input int depth);
    ctx_open(ctx, .weight(1), .ways(8'b1100_0000), .rd_bytes_per_us(rate), .sid(sid),
             .prot(NONSECURE), .best_effort(1'b1), .depth(depth), .out_cap(16), .mshr_cap(16));
    env.ring_setup(ctx, WEAK_RINGS + longint'(ctx) * 40'h1_0000, WEAK_RING_LOG2);
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h2);
  endtask

  // Queue one job to a destination of its own, between guard words.
  task automatic part_submit(input int ctx, input eye_e eye, input scale_e scale,
                             input bit doorbell);
    part_job_t job;
    int width = env.shadow_cfg[eye].width >> scale;
    int height = env.shadow_cfg[eye].height >> scale;
    int unsigned words[];
    bit prot[];

    job.ctx = ctx;
    job.eye = eye;
    job.scale = scale;
    job.dst = weak_dst(ctx) + longint'(part_submitted[ctx]) * PART_JOB_STRIDE;
    job.pitch = weak_pitch(eye, scale);
    job.checked = 1'b0;
    for (int y = 0; y <= wb_tile_rows(height); y++) begin
      for (int x = 0; x < job.pitch / 4; x++) begin
        slr_tb_mem_pkg::write32(job.dst + longint'(y) * job.pitch + 4 * x, WB_GUARD);
      end
    end
    env.render_wb(env.active_cfg[eye], scale, RGBA8, ctx, words, prot);
    env.wb_watch(job.dst, job.pitch, width, height, RGBA8, prot);
    job_submit(ctx, .kind(WRITEBACK), .dst(job.dst), .scale(scale), .eye(eye), .fmt(RGBA8),
               .pitch(job.pitch), .tag(part_submitted[ctx]), .doorbell(doorbell));
    env.wr_ranges[env.wr_ranges.size() - 1].hi =
        job.dst + longint'(job.pitch) * wb_tile_rows(height) - 1;
    job.index = env.ring_prod[ctx];
    part_jobs.push_back(job);
    part_submitted[ctx]++;
  endtask

  // Check the images of the jobs completed since the last call, keep four
  // jobs waiting in each running ring, and compare every frame that ended.
  task automatic part_service(input bit [7:0] running, input eye_e eyes[8],
                              input scale_e scales[8]);
    for (int c = 0; c < 8; c++) begin
      logic [31:0] cons;
      if (!running[c]) continue;
      reg_read(env.caddr(c, C_RING_CONS), cons);
      foreach (part_jobs[j]) begin
        if (part_jobs[j].ctx != c || part_jobs[j].checked ||
            int'(cons[15:0]) < part_jobs[j].index) continue;
        part_jobs[j].checked = 1'b1;
        void'(env.check_wb_image($sformatf("ctx %0d job %0d", c, part_jobs[j].index - 1),
                                 env.active_cfg[part_jobs[j].eye], part_jobs[j].scale, RGBA8, c,
                                 part_jobs[j].dst, part_jobs[j].pitch, WB_GUARD));
      end
      while (((env.ring_prod[c] - int'(cons[15:0])) & 16'hFFFF) < PART_QUEUED) begin
        part_submit(c, eyes[c], scales[c], 1'b1);
      end
    end
    for (int e = 0; e < 2; e++) begin
      while (part_frame_next[e] < frames_of(e)) begin
        check_frame(.eye(eye_e'(e)), .tol_lsb(TOL), .frame(part_frame_next[e]),
                    .fill_tag("underrun"));
        part_frame_next[e]++;
      end
    end
  endtask

  function automatic longint unsigned part_gap_now();
    return (cycle - part_last_aw > part_gap_max) ? cycle - part_last_aw : part_gap_max;
  endfunction

  function automatic int part_jobs_checked(input int ctx);
    int count = 0;
    foreach (part_jobs[j]) begin
      if (part_jobs[j].ctx == ctx && part_jobs[j].checked) count++;
    end
    return count;
  endfunction

  // Run the warm-up and the window of one phase. Bursts and the longest gap
  // are ctx 6's over the window, and the gap runs to the window's ends, so
  // a window without a burst of ctx 6 has a gap of the whole window. Read
  // bytes are ctx 5's over the window. Underrun beats are counted over the
  // window, or from the start of the warm-up when count_warmup is set.
  task automatic part_phase(input string name, input bit [7:0] running, input eye_e eyes[8],
                            input scale_e scales[8], input bit count_warmup,
                            output longint unsigned bursts, output longint unsigned gap,
                            output longint unsigned read_bytes, output int underruns,
                            output longint unsigned window);
    longint unsigned start;
    longint unsigned start_bursts;
    longint unsigned start_bytes;
    longint unsigned phase_start = cycle;
    int fill_start = weak_fill_now();

    note($sformatf("phase %s: warm-up of %0d cycles", name, PART_WARMUP));
    while (cycle - phase_start < PART_WARMUP) begin
      wait_cycles(PART_STEP);
      part_service(running, eyes, scales);
    end

    // count over the window
    start = cycle;
    start_bursts = mem.writes_of_user[OTHER_SID];
    start_bytes = weak_rd_bytes[LOCK_SID];
    if (!count_warmup) begin
      fill_start = weak_fill_now();
    end
    part_gap_max = 0;
    part_last_aw = cycle;
    part_gap_on = 1'b1;
    while (cycle - start < PART_WINDOW) begin
      wait_cycles(PART_STEP);
      part_service(running, eyes, scales);
      if ((cycle - start) % 10_000 < PART_STEP) begin
        note($sformatf("%s, %0d cycles: ctx 6 %0d bursts, longest gap %0d, ctx 5 %0d read bytes and %0d reads held, %0d underrun beats",
                       name, cycle - start, mem.writes_of_user[OTHER_SID] - start_bursts,
                       part_gap_now(), weak_rd_bytes[LOCK_SID] - start_bytes,
                       mem.held_reads(LOCK_SID), weak_fill_now() - fill_start));
      end
    end
    part_gap_on = 1'b0;
    window = cycle - start;
    gap = part_gap_now();
    bursts = mem.writes_of_user[OTHER_SID] - start_bursts;
    read_bytes = weak_rd_bytes[LOCK_SID] - start_bytes;
    underruns = weak_fill_now() - fill_start;
    $display("%s: window of %0d cycles, ctx 6 %0d write bursts, longest gap %0d cycles, %0d jobs checked; ctx 5 %0d read bytes; %0d underrun beats",
             name, window, bursts, gap, part_jobs_checked(6), read_bytes, underruns);
  endtask

  // The eyes show ctx 0's two layers and ctx 1's layer minified 2x. Ctx 6
  // writes back eye 0 at full scale alone, then beside ctx 5, which writes
  // back eye 1 at 1/8 scale on the same two ways, held either by a bucket of
  // 3 bytes/us or by texel reads that never return.
  task automatic test_weak_be_partial(input bit noreply);
    hmat_t h;
    eye_e eyes[8] = '{default: LEFT};
    scale_e scales[8] = '{default: FULL};
    longint unsigned bursts[2];
    longint unsigned gaps[2];
    longint unsigned bytes[2];
    longint unsigned windows[2];
    longint unsigned gap_bound;
    int underruns[2];
    int most;
    int multi;
    int quads;
    longint unsigned doorbell;
    longint unsigned start_bursts;
    real microseconds;
    logic [31:0] pending;
    logic [31:0] status;
    logic [31:0] code;
    watchdog_cycles = 400_000;

    // displays and contexts
    wb_display_setup(WEAK_PANEL, WEAK_PANEL, 1'b0);
    sink_timing(173, 200, 500);
    mem.set_latency(100, 300);
    env.fill_texture(RGBA8, WEAK_MIN_TEX, 640, 160, 160, 2);
    ctx_open(1, .ways(8'b0011_0000), .sid(8'h61), .prot(NONSECURE), .out_cap(64),
             .mshr_cap(64));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(WEAK_MIN_TEX), .pitch(640),
               .w(160), .h(160), .border(32'h8040_2010));
    make_homography(h, 7.0, 2.0, WEAK_PANEL / 2.0, WEAK_PANEL / 2.0, 80.0, 80.0);
    pose_write(.eye(RIGHT), .h(h), .layer(0));
    part_ctx(6, OTHER_SID, 0, 4096);
    part_ctx(5, LOCK_SID, noreply ? 0 : PART_RATE, PART_DEPTH);
    eyes[5] = RIGHT;
    scales[5] = EIGHTH;

    // start both eyes and wait for the commits
    engine_start(2'b11);
    apb_flush();
    do begin
      wait_cycles(20);
      reg_read(env.gaddr(G_POSE_COMMIT), pending);
    end while (pending[1:0] != 2'b00);
    note("pose commits taken");
    part_frame_next[0] = frames_of(0);
    part_frame_next[1] = frames_of(1);

    // ctx 6 alone, underruns over the window because the warm-up holds the cold frame
    for (int j = 0; j < PART_QUEUED; j++) begin
      part_submit(6, LEFT, FULL, j == PART_QUEUED - 1);
    end
    apb_flush();
    part_phase("alone", 8'b0100_0000, eyes, scales, 1'b0, bursts[0], gaps[0], bytes[0],
               underruns[0], windows[0]);

    // ctx 5 beside it, with its texel reads held from the first when it gets no reply
    if (noreply) begin
      part_hold_lo = WEAK_MIN_TEX;
      part_hold_hi = WEAK_MIN_TEX + 640 * 160 - 1;
      part_hold_reads = 0;
      slr_tb_mem_pkg::add_user_hold(int'(LOCK_SID), part_hold_lo, part_hold_hi);
      note($sformatf("ctx 5 reads of 0x%010h to 0x%010h held from cycle %0d", part_hold_lo,
                     part_hold_hi, cycle));
    end
    for (int j = 0; j < PART_QUEUED; j++) begin
      part_submit(5, RIGHT, EIGHTH, j == PART_QUEUED - 1);
    end
    apb_flush();
    doorbell = cycle;
    start_bursts = mem.writes_of_user[LOCK_SID];
    part_phase("beside ctx 5", 8'b0110_0000, eyes, scales, 1'b1, bursts[1], gaps[1], bytes[1],
               underruns[1], windows[1]);
    if (part_last_burst >= doorbell) begin
      note($sformatf("ctx 6 wrote its last burst %0d cycles after ctx 5's doorbell, ctx 5 wrote %0d bursts since",
                     part_last_burst - doorbell, mem.writes_of_user[LOCK_SID] - start_bursts));
    end else begin
      note($sformatf("ctx 6 wrote its last burst %0d cycles before ctx 5's doorbell, ctx 5 wrote %0d bursts since",
                     doorbell - part_last_burst, mem.writes_of_user[LOCK_SID] - start_bursts));
    end

    // the case needs groups of several passes from ctx 5
    weak_passes(env.active_cfg[1].layer[0], WEAK_PANEL, WEAK_PANEL, 3, most, multi, quads);
    env.checks_done++;
    note($sformatf("ctx 5 writeback quads: %0d of %0d need more than one pass, at most %0d",
                   multi, quads, most));
    if (most < 2) begin
      env.check_fail("no writeback quad of ctx 5 needs a second pass, so the case is void");
    end

    // ctx 5 reads within its bucket, or has texel reads that are never answered
    env.checks_done++;
    microseconds = real'(windows[1]) / 450.0;
    if (!noreply) begin
      note($sformatf("ctx 5 read %0d bytes in %0.1f us against a bucket of %0d bytes/us and depth %0d",
                     bytes[1], microseconds, PART_RATE, PART_DEPTH));
      if (bytes[1] == 0) begin
        env.check_fail("ctx 5 read nothing in the window");
      end else if (real'(bytes[1]) > PART_RATE * microseconds + PART_DEPTH + 64) begin
        env.check_fail($sformatf("ctx 5 read %0d bytes, more than its bucket allows", bytes[1]));
      end
    end else begin
      int held = mem.held_reads(LOCK_SID);
      note($sformatf("ctx 5 issued %0d texel reads since the hold, %0d of them still held",
                     part_hold_reads, held));
      if (part_hold_reads == 0) begin
        env.check_fail("ctx 5 issued no texel read, so no read was held and the case is void");
      end else if (held != part_hold_reads) begin
        env.check_fail($sformatf("%0d of ctx 5's %0d held texel reads were answered",
                                 part_hold_reads - held, part_hold_reads));
      end
    end

    // ctx 6 runs on, unhalted, with images equal to the model
    reg_read(env.caddr(6, C_STATUS), status);
    reg_read(env.caddr(6, C_FAULT_CODE), code);
    env.checks_done++;
    note($sformatf("ctx 6: C_STATUS 0x%0h, C_FAULT_CODE 0x%0h, %0d jobs checked", status, code,
                   part_jobs_checked(6)));
    if (status[CSTAT_HALTED] || code[3:0] != 4'h0) begin
      env.check_fail($sformatf("ctx 6 halted or faulted (C_STATUS 0x%0h, code %0d)", status,
                               code[3:0]));
    end
    if (part_jobs_checked(6) == 0) begin
      env.check_fail("ctx 6 completed no job");
    end

    // Bound the longest gap beside ctx 5 by twice the gap alone and one
    // pass-over wait, because a context held by its own reads may keep the
    // writeback turn for 1024 cycles before it is passed over.
    gap_bound = 2 * gaps[0] + PART_PASS_OVER;
    env.checks_done++;
    $display("ctx 6 longest gap between write bursts: %0d cycles alone, %0d beside ctx 5 (bound %0d)",
             gaps[0], gaps[1], gap_bound);
    if (gaps[1] > gap_bound) begin
      env.target_miss("be_gap", $sformatf("ctx 6 wrote no burst for %0d cycles beside ctx 5, %0d alone",
                                          gaps[1], gaps[0]));
    end
    weak_move(noreply ? "ctx 6 and ctx 5 without read replies" : "ctx 6 and the throttled ctx 5",
              bursts[0], bursts[1]);
    weak_underruns("without ctx 5", underruns[0]);
    weak_underruns("with ctx 5", underruns[1]);
    weak_phase_end();
  endtask

  // ---------------------------------------------------------------------------

  task automatic run_weak_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_weak_bresp_hold": test_weak_bresp_hold();
      "top_wb_hold_release": test_wb_hold_release();
      "top_weak_wq_share": test_weak_wq_share();
      "top_weak_be_lock": test_weak_be_lock();
      "top_weak_mesh_owner": test_weak_mesh_owner();
      "top_weak_be_park": test_weak_be_park();
      "top_weak_be_partial_bucket": test_weak_be_partial(1'b0);
      "top_weak_be_partial_noreply": test_weak_be_partial(1'b1);
      default: found = 1'b0;
    endcase
  endtask
