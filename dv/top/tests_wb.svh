// Writeback, YUV and sharpen tests

  localparam longint unsigned WB_RINGS = 40'h70_0000_0000;
  localparam longint unsigned WB_IMAGES = 40'h90_4000_0000;
  localparam longint unsigned YUV_LUMA = 40'h80_4000_0000;
  localparam longint unsigned YUV_CHROMA = 40'h80_5000_0000;
  localparam int unsigned WB_GUARD = 32'hA5A5_A5A5;

  localparam int SHARP_IDENTITY[9] = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
  localparam int SHARP_DEFAULT[9] = '{0, -1, 0, -1, 20, -1, 0, -1, 0};
  localparam int SHARP_STRONG[9] = '{-8, -8, -8, -8, 72, -8, -8, -8, -8};
  localparam int SHARP_EXTREME[9] = '{-128, 127, -128, 127, 127, 127, -128, 127, -128};

  // ---------------------------------------------------------------------------
  // write-side bookkeeping of writeback jobs

  int         wb_aws[int];
  int         wb_bs[int];
  int         wb_berrs[int];
  bit         wb_closed[int];
  int         wb_aws_after_close[int];
  int         wb_aw_range[16][$];
  int         wb_job_range[8] = '{default: -1};
  bit         wb_expect_fault[8] = '{default: 1'b0};
  int         wb_irq_rises[8] = '{default: 0};
  logic [7:0] wb_irq_r = '0;
  int         wb_open_bursts = 0;
  int         wb_max_open_bursts = 0;
  longint     wb_irq_cycle[8] = '{default: -1};
  longint     wb_first_read[int];

  function automatic int wb_range_of(longint unsigned addr);
    foreach (env.wr_ranges[i]) begin
      if (addr >= env.wr_ranges[i].lo && addr + 63 <= env.wr_ranges[i].hi) begin
        return i;
      end
    end
    return -1;
  endfunction

  // An interrupt of a context with a job watched here must come after every
  // write response of the job, unless the job is expected to fault.
  function automatic void wb_irq_rise(int ctx);
    int r = wb_job_range[ctx];
    wb_irq_rises[ctx]++;
    wb_irq_cycle[ctx] = longint'(cycle);
    wb_closed[r] = 1'b1;
    if (wb_expect_fault[ctx]) begin
      note($sformatf("ctx %0d interrupt with %0d of %0d write responses in, %0d errors", ctx,
                     wb_bs[r], wb_aws[r], wb_berrs[r]));
      return;
    end
    env.checks_done++;
    if (wb_aws[r] == 0 || wb_bs[r] != wb_aws[r]) begin
      env.check_fail($sformatf("ctx %0d raised its interrupt with %0d of %0d write responses in",
                               ctx, wb_bs[r], wb_aws[r]));
    end else begin
      note($sformatf("ctx %0d interrupt after all %0d write responses", ctx, wb_aws[r]));
    end
  endfunction

  always @(posedge clk) begin
    int r;
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        wb_aw_range[i].delete();
      end
      wb_open_bursts = 0;
      wb_irq_r <= '0;
    end else begin
      if (arvalid && arready && !(araddr >= WB_RINGS && araddr < WB_RINGS + 8 * 4096) &&
          !wb_first_read.exists(int'(aruser))) begin
        wb_first_read[int'(aruser)] = longint'(cycle);
      end
      if (awvalid && awready) begin
        r = wb_range_of(awaddr);
        wb_aw_range[awid].push_back(r);
        wb_open_bursts++;
        if (wb_open_bursts > wb_max_open_bursts) begin
          wb_max_open_bursts = wb_open_bursts;
        end
        if (r >= 0 && wb_aws.exists(r)) begin
          wb_aws[r]++;
          if (wb_closed[r]) begin
            wb_aws_after_close[r]++;
          end
        end
      end
      if (bvalid && bready && wb_aw_range[bid].size() != 0) begin
        r = wb_aw_range[bid].pop_front();
        wb_open_bursts--;
        if (r >= 0 && wb_bs.exists(r)) begin
          wb_bs[r]++;
          if (bresp != 2'b00) begin
            wb_berrs[r]++;
          end
        end
      end
      for (int c = 0; c < 8; c++) begin
        if (ctx_irq[c] && !wb_irq_r[c] && wb_job_range[c] >= 0) begin
          wb_irq_rise(c);
        end
      end
      wb_irq_r <= ctx_irq;
    end
  end

  // report the underrun beats of every frame as it ends
  int wb_frames_seen[2] = '{0, 0};
  int wb_fill_seen[2] = '{0, 0};

  always @(posedge clk) begin
    if (sink0.frames_done != wb_frames_seen[0]) begin
      note($sformatf("output 0 frame %0d: %0d underrun beats", sink0.frames_done - 1,
                     sink0.underrun_beats - wb_fill_seen[0]));
      wb_frames_seen[0] = sink0.frames_done;
      wb_fill_seen[0] = sink0.underrun_beats;
    end
    if (sink1.frames_done != wb_frames_seen[1]) begin
      note($sformatf("output 1 frame %0d: %0d underrun beats", sink1.frames_done - 1,
                     sink1.underrun_beats - wb_fill_seen[1]));
      wb_frames_seen[1] = sink1.frames_done;
      wb_fill_seen[1] = sink1.underrun_beats;
    end
  end

  // ---------------------------------------------------------------------------
  // writeback helpers

  // best-effort job context with its own ring and interrupts
  task automatic wb_job_ctx(input int ctx, input bit [7:0] sid, input bit [2:0] prot,
                            input int rate = 0, input int depth = 4096, input int out_cap = 32);
    ctx_open(ctx, .weight(1), .ways(8'b1111_0000), .rd_bytes_per_us(rate), .sid(sid),
             .prot(prot), .best_effort(1'b1), .depth(depth), .out_cap(out_cap));
    env.ring_setup(ctx, WB_RINGS + 64'(ctx) * 4096, 3);
    env.reg_write(env.caddr(ctx, C_IRQ_ENABLE), 32'h3);
  endtask

  function automatic int wb_tile_rows(int height);
    return ((height + 15) / 16) * 16;
  endfunction

  // Fill the destination and one row past its last tile row with guard words,
  // then queue the job. The watched range covers every tile row, because rows
  // past the image may be written with their strobes low.
  task automatic wb_submit(input int ctx, input eye_e eye, input scale_e scale,
                           input tex_fmt_e fmt, input longint unsigned dst, input int pitch,
                           input int tag);
    int width = env.shadow_cfg[eye].width >> scale;
    int height = env.shadow_cfg[eye].height >> scale;
    int unsigned words[];
    bit prot[];
    int r;

    // the write-port scoreboard takes the protected flags of the image
    env.render_wb(env.active_cfg[eye], scale, fmt, ctx, words, prot);
    env.wb_watch(dst, pitch, width, height, fmt, prot);

    for (int y = 0; y <= wb_tile_rows(height); y++) begin
      for (int x = 0; x < pitch / 4; x++) begin
        slr_tb_mem_pkg::write32(dst + longint'(y) * pitch + 4 * x, WB_GUARD);
      end
    end
    job_submit(ctx, .kind(WRITEBACK), .dst(dst), .scale(scale), .eye(eye), .fmt(fmt),
               .pitch(pitch), .tag(tag));
    r = env.wr_ranges.size() - 1;
    env.wr_ranges[r].hi = dst + longint'(pitch) * wb_tile_rows(height) - 1;
    wb_aws[r] = 0;
    wb_bs[r] = 0;
    wb_berrs[r] = 0;
    wb_closed[r] = 1'b0;
    wb_aws_after_close[r] = 0;
    wb_job_range[ctx] = r;
  endtask

  // Poll until RING_CONS reaches cons or the context halts.
  task automatic wb_wait(input int ctx, input int cons, input int max_polls, output bit done);
    logic [31:0] data;
    logic [31:0] status;
    done = 1'b0;
    for (int poll = 0; poll < max_polls; poll++) begin
      reg_read(env.caddr(ctx, C_RING_CONS), data);
      reg_read(env.caddr(ctx, C_STATUS), status);
      if (data[15:0] == 16'(cons)) begin
        done = 1'b1;
        return;
      end
      if (status[CSTAT_HALTED]) begin
        return;
      end
      wait_cycles(400);
    end
  endtask

  // Ring, interrupt and write-response state of a completed job
  task automatic wb_check_done(input int ctx, input int cons, input int width, input int height,
                               input string what);
    int r = wb_job_range[ctx];
    int min_bursts = ((width + 15) / 16) * height;
    apb.post_read_check(env.caddr(ctx, C_RING_CONS), 32'(cons), 32'hFFFF, APB_PRIV_SECURE,
                        {what, " C_RING_CONS"});
    apb.post_read_check(env.caddr(ctx, C_IRQ_STATUS), 32'h1, 32'h7, APB_PRIV_SECURE,
                        {what, " C_IRQ_STATUS"});
    apb.post_read_check(env.caddr(ctx, C_STATUS), 32'h1, 32'hF, APB_PRIV_SECURE,
                        {what, " C_STATUS"});
    apb.post_read_check(env.caddr(ctx, C_FAULT_CODE), 32'h0, 32'hF, APB_PRIV_SECURE,
                        {what, " C_FAULT_CODE"});
    apb_flush();
    env.checks_done++;
    if (ctx_irq[ctx] !== 1'b1) begin
      env.check_fail($sformatf("%s: o_ctx_irq[%0d] is low after JOB_DONE", what, ctx));
    end
    if (!wb_closed[r]) begin
      env.check_fail($sformatf("%s: the job completed without a rise of o_ctx_irq[%0d]", what, ctx));
    end
    if (wb_aws[r] < min_bursts || wb_bs[r] != wb_aws[r] || wb_berrs[r] != 0) begin
      env.check_fail($sformatf("%s: %0d bursts (at least %0d expected), %0d responses, %0d errors",
                               what, wb_aws[r], min_bursts, wb_bs[r], wb_berrs[r]));
    end else begin
      note($sformatf("%s: %0d bursts, all answered OKAY", what, wb_aws[r]));
    end
  endtask

  // clear JOB_DONE and see the interrupt fall
  task automatic wb_clear_done(input int ctx);
    env.reg_write(env.caddr(ctx, C_IRQ_STATUS), 32'h1);
    apb_flush();
    wait_cycles(2);
    env.checks_done++;
    if (ctx_irq[ctx] !== 1'b0) begin
      env.check_fail($sformatf("o_ctx_irq[%0d] stays high after JOB_DONE is cleared", ctx));
    end
  endtask

  // Check a job that faulted on a write response: fault record, halt, no
  // completion, and a fault address inside the error range.
  task automatic wb_check_fault(input int ctx, input int code, input longint unsigned lo,
                                input longint unsigned hi, input string what);
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint unsigned fault_addr;
    apb.post_read_check(env.caddr(ctx, C_FAULT_CODE), 32'(code), 32'hF, APB_PRIV_SECURE,
                        {what, " C_FAULT_CODE"});
    apb.post_read_check(env.caddr(ctx, C_STATUS), 32'h3, 32'hB, APB_PRIV_SECURE,
                        {what, " C_STATUS"});
    apb.post_read_check(env.caddr(ctx, C_IRQ_STATUS), 32'h2, 32'h7, APB_PRIV_SECURE,
                        {what, " C_IRQ_STATUS"});
    apb.post_read_check(env.caddr(ctx, C_RING_CONS), 32'h0, 32'hFFFF, APB_PRIV_SECURE,
                        {what, " C_RING_CONS"});
    reg_read(env.caddr(ctx, C_FAULT_ADDR_LO), addr_lo);
    reg_read(env.caddr(ctx, C_FAULT_ADDR_HI), addr_hi);
    fault_addr = {addr_hi[7:0], addr_lo};
    env.checks_done++;
    if (fault_addr < lo || fault_addr > hi) begin
      env.check_fail($sformatf("%s: fault address 0x%010h outside the error range 0x%010h to 0x%010h",
                               what, fault_addr, lo, hi));
    end else begin
      note($sformatf("%s: fault code %0d at 0x%010h", what, code, fault_addr));
    end
    if (ctx_irq[ctx] !== 1'b1) begin
      env.check_fail($sformatf("%s: o_ctx_irq[%0d] is low after the fault", what, ctx));
    end
  endtask

  // display of eye 0, and of eye 1 when asked, from contexts 0 and 1
  task automatic wb_display_setup(input int width, input int height, input bit both_eyes);
    hmat_t h;
    panel_setup(width, height);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 60, 20));
    env.fill_texture(RGBA8, TEX0, 512, 120, 96, 0);
    env.fill_texture(RGBA8, TEX1, 256, 48, 48, 1);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(512), .w(120), .h(96),
               .border(32'hFF30_6090));
    make_homography(h, 6.0, 1.1, width / 2.0, height / 2.0, 60.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .border(32'h4020_1008));
    make_homography(h, -8.0, 0.9, width / 2.0, height / 2.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(8), .y0(12), .x1(width - 20), .y1(height - 8));
    if (both_eyes) begin
      env.fill_texture(RGB10A2, TEX2, 512, 100, 80, 2);
      ctx_open(1, .ways(8'b1111_0000), .sid(8'h61), .prot(NONSECURE), .out_cap(64));
      layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGB10A2), .base(TEX2), .pitch(512), .w(100),
                 .h(80), .border(32'h8040_2010));
      make_homography(h, -4.0, 1.2, width / 2.0, height / 2.0, 50.0, 40.0);
      pose_write(.eye(RIGHT), .h(h), .layer(0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // writeback tests

  // Eight jobs of one context, every scale in both formats, each at its own
  // address and with a pitch above the minimum, while eye 0 displays.
  task automatic test_wb_scales();
    watchdog_cycles = 1_500_000;
    wb_display_setup(96, 64, 1'b0);
    wb_job_ctx(2, 8'h72, NONSECURE);
    run_frames(1);

    for (int i = 0; i < 8; i++) begin
      scale_e scale = scale_e'(i % 4);
      tex_fmt_e fmt = (i < 4) ? RGBA8 : RGB10A2;
      int width = 96 >> scale;
      int height = 64 >> scale;
      int pitch = ((4 * width + 63) / 64) * 64 + 64 * (1 + i % 3);
      longint unsigned dst = WB_IMAGES + 64'(i) * 64'h10_0000 + 64'(64 * i);
      string what = $sformatf("job %0d (scale 1/%0d, %s)", i, 1 << scale, fmt == RGBA8 ?
                              "RGBA8" : "RGB10A2");
      bit done;
      note($sformatf("%s to 0x%010h, pitch %0d", what, dst, pitch));
      wb_submit(2, LEFT, scale, fmt, dst, pitch, 16'h100 + i);
      wb_wait(2, i + 1, 200, done);
      if (!done) begin
        env.check_fail($sformatf("%s did not complete", what));
        break;
      end
      wb_check_done(2, i + 1, width, height, what);
      void'(env.check_wb_image(what, env.active_cfg[0], scale, fmt, 2, dst, pitch, WB_GUARD));
      wb_clear_done(2);
    end

    run_frames(1);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    foreach (wb_aws_after_close[r]) begin
      if (wb_aws_after_close[r] != 0) begin
        env.check_fail($sformatf("%0d writes to a completed job's destination", wb_aws_after_close[r]));
      end
    end
  endtask

  // Three jobs of three contexts while both eyes display, write responses late
  // and under backpressure. One job takes SLVERR on part of its destination and
  // one DECERR on all of it: those contexts fault and the third completes.
  // What the engine does while an eye is below its lead floor, and a
  // snapshot at the first underrun beats, to find what holds the eye
  typedef enum int {
    LOW_CYCLES,
    LOW_DUE,
    LOW_GEN_EYE,
    LOW_GEN_OTHER_EYE,
    LOW_GEN_BE,
    LOW_GEN_NONE,
    LOW_QUEUE_FULL,
    LOW_SLOT_HELD,
    LOW_HEAD_WAIT,
    LOW_CACHE_OUT_HELD,
    LOW_MSHR_BUSY,
    LOW_KINDS
  } low_kind_e;

  bit              wb_low_on = 1'b0;
  longint unsigned wb_low[2][LOW_KINDS];
  int              wb_underrun_shots = 0;
  bit [1:0]        wb_underrun_prev = '0;

  always @(posedge clk) begin
    if (rst_n && wb_low_on) begin
      int mshrs;
      mshrs = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        mshrs += int'(u_dut.u_tcache.mshr_count[c]);
      end
      for (int e = 0; e < 2; e++) begin
        if (u_dut.lead_low[e]) begin
          wb_low[e][LOW_CYCLES]++;
          if (u_dut.u_sched.rt_ok[e]) wb_low[e][LOW_DUE]++;
          if (u_dut.u_sched.gen && !u_dut.u_sched.gen_be) begin
            if (u_dut.u_sched.gen_eye == e[0]) wb_low[e][LOW_GEN_EYE]++;
            else wb_low[e][LOW_GEN_OTHER_EYE]++;
          end
          if (u_dut.u_sched.gen && u_dut.u_sched.gen_be) wb_low[e][LOW_GEN_BE]++;
          if (!u_dut.u_sched.gen) wb_low[e][LOW_GEN_NONE]++;
          if (!u_dut.u_sched.adv) wb_low[e][LOW_QUEUE_FULL]++;
          if (u_dut.u_sched.o_slot_valid && !u_dut.u_sched.i_slot_ready) wb_low[e][LOW_SLOT_HELD]++;
          if (u_dut.u_tcache.head_valid[e] && !u_dut.u_tcache.u_out.ready[e]) begin
            wb_low[e][LOW_HEAD_WAIT]++;
          end
          if (u_dut.tex_valid && !u_dut.tex_ready) wb_low[e][LOW_CACHE_OUT_HELD]++;
          if (mshrs >= 120) wb_low[e][LOW_MSHR_BUSY]++;
        end
        if (u_dut.u_out.o_underrun_evt[e] && !wb_underrun_prev[e] && wb_underrun_shots < 12) begin
          wb_underrun_shots++;
          $display("[cycle %0d] eye %0d underrun starts: due %0b, walker unit be %0b ctx %0d, gen %0b be %0b, queue ready %0b, slot valid %0b ready %0b, head valid %0b ready %0b, MSHRs %0d (writeback %0d), cache out valid %0b ready %0b",
                   cycle, e, u_dut.u_sched.rt_ok[e], u_dut.u_sched.u_walker.unit_be_r,
                   u_dut.u_sched.u_walker.unit_ctx_r, u_dut.u_sched.gen, u_dut.u_sched.gen_be,
                   u_dut.u_sched.adv, u_dut.u_sched.o_slot_valid, u_dut.u_sched.i_slot_ready,
                   u_dut.u_tcache.head_valid[e], u_dut.u_tcache.u_out.ready[e], mshrs,
                   u_dut.u_tcache.mshr_be_count, u_dut.tex_valid, u_dut.tex_ready);
        end
        wb_underrun_prev[e] = u_dut.u_out.o_underrun_evt[e];
      end
    end
  end

  function automatic void wb_low_report();
    for (int e = 0; e < 2; e++) begin
      $display("eye %0d below its lead floor %0d cycles: due %0d, walker on the eye %0d, on the other eye %0d, on writeback %0d, idle %0d, issue queue full %0d, slot held %0d, queue head waiting on fills %0d, cache output held %0d, 120 or more MSHRs busy %0d",
               e, wb_low[e][LOW_CYCLES], wb_low[e][LOW_DUE], wb_low[e][LOW_GEN_EYE],
               wb_low[e][LOW_GEN_OTHER_EYE], wb_low[e][LOW_GEN_BE], wb_low[e][LOW_GEN_NONE],
               wb_low[e][LOW_QUEUE_FULL], wb_low[e][LOW_SLOT_HELD], wb_low[e][LOW_HEAD_WAIT],
               wb_low[e][LOW_CACHE_OUT_HELD], wb_low[e][LOW_MSHR_BUSY]);
    end
  endfunction

  task automatic test_wb_errors();
    localparam int PITCH2 = 192;
    localparam int PITCH3 = 320;
    localparam int PITCH4 = 128;
    longint unsigned dst2 = WB_IMAGES;
    longint unsigned dst3 = WB_IMAGES + 64'h10_0000;
    longint unsigned dst4 = WB_IMAGES + 64'h20_0000;
    longint unsigned dst2b = WB_IMAGES + 64'h30_0000;
    longint unsigned err3_lo = dst3 + 32 * PITCH3;
    longint unsigned err3_hi = dst3 + 64 * PITCH3 - 1;
    longint unsigned err4_lo = dst4;
    longint unsigned err4_hi = dst4 + 16 * PITCH4 - 1;
    int aws_halted[2];
    bit done;
    logic [31:0] status3;
    logic [31:0] status4;
    watchdog_cycles = 1_500_000;

    mem.set_write_response(20, 400, 40);
    mem.set_backpressure(10, 10, 30, 30, 40);
    wb_display_setup(64, 64, 1'b1);
    wb_job_ctx(2, 8'h72, NONSECURE);
    wb_job_ctx(3, 8'h73, NONSECURE);
    wb_job_ctx(4, 8'h74, SECURE);
    slr_tb_mem_pkg::add_err_range(err3_lo, err3_hi, AXI_RESP_SLVERR);
    slr_tb_mem_pkg::add_err_range(err4_lo, err4_hi, AXI_RESP_DECERR);
    wb_expect_fault[3] = 1'b1;
    wb_expect_fault[4] = 1'b1;
    run_frames(1);

    note("three jobs");
    foreach (wb_low[e, k]) wb_low[e][k] = 0;
    wb_low_on = 1'b1;
    wb_submit(2, LEFT, HALF, RGB10A2, dst2, PITCH2, 16'h200);
    wb_submit(3, RIGHT, FULL, RGBA8, dst3, PITCH3, 16'h300);
    wb_submit(4, LEFT, QUARTER, RGBA8, dst4, PITCH4, 16'h400);
    wb_wait(2, 1, 200, done);
    if (!done) begin
      env.check_fail("the job of ctx 2 did not complete beside the faulting jobs");
    end else begin
      wb_check_done(2, 1, 32, 32, "ctx 2 job");
      void'(env.check_wb_image("ctx 2 job", env.active_cfg[0], HALF, RGB10A2, 2, dst2, PITCH2,
                               WB_GUARD));
      wb_clear_done(2);
    end

    // both faulting contexts halt
    for (int poll = 0; poll < 200; poll++) begin
      reg_read(env.caddr(3, C_STATUS), status3);
      reg_read(env.caddr(4, C_STATUS), status4);
      if (status3[CSTAT_HALTED] && status4[CSTAT_HALTED]) begin
        break;
      end
      wait_cycles(400);
    end
    wb_check_fault(3, FAULT_WR_SLVERR, err3_lo, err3_hi, "ctx 3 job");
    wb_check_fault(4, FAULT_WR_DECERR, err4_lo, err4_hi, "ctx 4 job");
    env.checks_done++;
    if (ctx_irq !== 8'b0001_1000) begin
      env.check_fail($sformatf("o_ctx_irq is %08b, expected ctx 3 and 4 only", ctx_irq));
    end

    // A halted context's writes must stop. Let bursts already issued drain,
    // then count from there across another job of ctx 2.
    wait_cycles(3_000);
    aws_halted[0] = wb_aws[wb_job_range[3]];
    aws_halted[1] = wb_aws[wb_job_range[4]];
    note("second job of ctx 2");
    wb_submit(2, RIGHT, EIGHTH, RGBA8, dst2b, 64, 16'h201);
    wb_wait(2, 2, 200, done);
    if (!done) begin
      env.check_fail("the second job of ctx 2 did not complete");
    end else begin
      wb_check_done(2, 2, 8, 8, "ctx 2 second job");
      void'(env.check_wb_image("ctx 2 second job", env.active_cfg[1], EIGHTH, RGBA8, 2, dst2b, 64,
                               WB_GUARD));
    end
    env.checks_done++;
    if (wb_aws[wb_job_range[3]] != aws_halted[0] || wb_aws[wb_job_range[4]] != aws_halted[1]) begin
      env.check_fail($sformatf("halted contexts went on writing: ctx 3 %0d to %0d, ctx 4 %0d to %0d bursts",
                               aws_halted[0], wb_aws[wb_job_range[3]], aws_halted[1],
                               wb_aws[wb_job_range[4]]));
    end
    note($sformatf("bursts before the halt settled: ctx 3 %0d, ctx 4 %0d", aws_halted[0],
                   aws_halted[1]));

    // the late responses must have overlapped
    env.checks_done++;
    note($sformatf("at most %0d write bursts awaited their response", wb_max_open_bursts));
    if (wb_max_open_bursts < 2) begin
      env.check_fail("write responses never overlapped, so their latency was not exercised");
    end

    // both displays carry on
    run_frames(1);
    wb_low_on = 1'b0;
    wb_low_report();
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));
  endtask

  // last quad of each context taken into writeback staging, to see the stimulus
  // reach a partly staged row pair
  bit wb_row_open[8] = '{default: 1'b0};

  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.u_wb.in_keep) begin
      wb_row_open[u_dut.u_out.u_wb.i_be.ctx] <= !u_dut.u_out.u_wb.row_end;
    end
  end

  // Reset ctx 2 while a row pair of its job is partly staged, then run a new
  // job of ctx 2 into another destination. Slow write responses keep the
  // quads in staging. The new image must equal the model, so no quad of the
  // old job may complete a row pair of the new one.
  task automatic test_wb_reset_staged();
    localparam int PITCH = 256;
    localparam int ATTEMPTS = 4;
    logic [31:0] data;
    bit seen;
    bit done;
    int cut = 0;
    watchdog_cycles = 1_500_000;

    mem.set_write_response(150, 400, 0);
    wb_display_setup(64, 64, 1'b1);
    wb_job_ctx(2, 8'h72, NONSECURE);
    env.reg_write(env.caddr(2, C_IRQ_ENABLE), 32'h7);
    run_frames(1);

    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      longint unsigned dst_old = WB_IMAGES + 64'(2 * attempt) * 64'h10_0000;
      longint unsigned dst_new = dst_old + 64'h10_0000;
      longint unsigned start;
      int wait_for = 40 + 23 * attempt;
      string what = $sformatf("attempt %0d", attempt);

      // stop the old job at a quad inside a row pair
      wb_expect_fault[2] = 1'b1;
      wb_submit(2, LEFT, FULL, RGBA8, dst_old, PITCH, 16'h500 + attempt);
      start = cycle;
      while (wb_aws[wb_job_range[2]] < 2 && cycle - start < 50_000) begin
        @(posedge clk);
      end
      repeat (wait_for) @(posedge clk);
      while (!wb_row_open[2] && cycle - start < 60_000) begin
        @(posedge clk);
      end
      apb.write(env.caddr(2, C_RESET), 32'h1);
      if (wb_row_open[2]) begin
        cut++;
      end
      note($sformatf("%s: C_RESET of ctx 2 with %0d quads staged, row pair %s", what,
                     int'(u_dut.u_out.u_wb.used[2]), wb_row_open[2] ? "open" : "closed"));
      iso_wait_irq(2, 100_000, seen);
      env.checks_done++;
      if (!seen) begin
        env.check_fail($sformatf("%s: ctx 2 raised no RESET_DONE interrupt", what));
        return;
      end
      reg_read(env.caddr(2, C_IRQ_STATUS), data);
      env.reg_write(env.caddr(2, C_IRQ_STATUS), data);
      apb_flush();

      // the next job starts from an empty staging queue
      wb_expect_fault[2] = 1'b0;
      env.ring_prod[2] = 0;
      wb_submit(2, LEFT, FULL, RGBA8, dst_new, PITCH, 16'h580 + attempt);
      wb_wait(2, 1, 300, done);
      if (!done) begin
        env.check_fail($sformatf("%s: the job after the reset did not complete", what));
        return;
      end
      wb_check_done(2, 1, 64, 64, {what, " job after the reset"});
      void'(env.check_wb_image({what, " job after the reset"}, env.active_cfg[0], FULL, RGBA8, 2,
                               dst_new, PITCH, WB_GUARD));
      wb_clear_done(2);
    end

    env.checks_done++;
    note($sformatf("resets with a row pair open: %0d of %0d", cut, ATTEMPTS));
    if (cut == 0) begin
      env.check_fail("no reset found a row pair partly staged");
    end
    run_frames(1);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));
  endtask

  // A non-secure job writes black where a protected layer contributes and a
  // secure job writes the pixels. The write-port scoreboard watches both.
  task automatic test_wb_protected();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned words[];
    bit prot_nonsecure[];
    bit prot_secure[];
    int protected_pixels = 0;
    int shown = 0;
    bit done;
    longint unsigned dst2 = WB_IMAGES;
    longint unsigned dst3 = WB_IMAGES + 64'h10_0000;
    watchdog_cycles = 1_000_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    env.fill_texture(RGBA8, TEX1, 256, 48, 48, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE), .out_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h51), .prot(SECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    make_homography(h, 3.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .protect(1'b1), .border(32'h0000_0000));
    make_homography(h, -6.0, 0.9, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(16), .y0(8), .x1(48), .y1(40));
    wb_job_ctx(2, 8'h72, NONSECURE);
    wb_job_ctx(3, 8'h73, SECURE);
    run_frames(1);

    // the scene must put protected pixels into both images
    cfg = env.active_cfg[0];
    env.render_wb(cfg, FULL, RGBA8, 2, words, prot_nonsecure);
    foreach (prot_nonsecure[i]) begin
      protected_pixels += prot_nonsecure[i];
    end
    env.render_wb(cfg, HALF, RGB10A2, 3, words, prot_secure);
    foreach (prot_secure[i]) begin
      if (prot_secure[i] && words[i][29:0] != 30'h0) begin
        shown++;
      end
    end
    note($sformatf("model: %0d protected pixels in the non-secure image, %0d shown in the secure one",
                   protected_pixels, shown));
    if (protected_pixels == 0 || shown == 0) begin
      env.check_fail("the scene does not put protected pixels into both images");
    end

    // the non-secure job must not read the protected layer at all
    wb_submit(2, LEFT, FULL, RGBA8, dst2, 256, 16'h20);
    wb_submit(3, LEFT, HALF, RGB10A2, dst3, 128, 16'h30);
    foreach (env.rd_ranges[i]) begin
      if (env.rd_ranges[i].lo == TEX1) begin
        env.rd_ranges[i].owners &= ~8'h04;
      end
    end

    wb_wait(2, 1, 200, done);
    if (!done) begin
      env.check_fail("the non-secure job did not complete");
    end else begin
      wb_check_done(2, 1, 64, 64, "non-secure job");
      void'(env.check_wb_image("non-secure job", cfg, FULL, RGBA8, 2, dst2, 256, WB_GUARD));
    end
    wb_wait(3, 1, 200, done);
    if (!done) begin
      env.check_fail("the secure job did not complete");
    end else begin
      wb_check_done(3, 1, 32, 32, "secure job");
      void'(env.check_wb_image("secure job", cfg, HALF, RGB10A2, 3, dst3, 128, WB_GUARD));
    end
    env.checks_done++;
    note($sformatf("write port: %0d protected pixels checked", env.protected_writes_checked));
    if (env.protected_writes_checked < protected_pixels) begin
      env.check_fail($sformatf("the write-port scoreboard saw %0d of %0d protected pixels",
                               env.protected_writes_checked, protected_pixels));
    end

    run_frames(1);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // A full-scale job held back by its own read rate spans several frame
  // commits, with pose and binding changes, and must still capture the frame
  // of its start.
  task automatic test_wb_capture();
    hmat_t h;
    ref_eye_t start_cfg;
    int unsigned start_words[];
    int unsigned end_words[];
    bit prot[];
    int changes = 0;
    int start_frame;
    int spanned;
    int differ = 0;
    int r;
    bit done = 1'b0;
    logic [31:0] data;
    longint unsigned dst = WB_IMAGES;
    watchdog_cycles = 2_500_000;

    wb_display_setup(64, 64, 1'b0);
    env.fill_texture(RGBA8, TEX3, 256, 48, 48, 3);
    wb_job_ctx(2, 8'h72, NONSECURE, .rate(200), .depth(256), .out_cap(4));
    run_frames(1);
    start_cfg = env.active_cfg[0];

    wb_submit(2, LEFT, FULL, RGBA8, dst, 256, 16'h40);
    r = wb_job_range[2];

    // The capture is taken when the first tile is picked, so wait for the first burst.
    for (int poll = 0; poll < 2000 && wb_aws[r] == 0; poll++) begin
      wait_cycles(50);
    end
    reg_read(env.caddr(2, C_RING_CONS), data);
    if (wb_aws[r] == 0 || data[15:0] != 16'h0) begin
      env.check_fail($sformatf("job wrote %0d bursts with RING_CONS %0d before the first change",
                               wb_aws[r], data[15:0]));
      return;
    end
    start_frame = frames_of(0);
    note($sformatf("job started, first burst seen in frame %0d", start_frame));

    // change the pose and the binding of eye 0 every frame until the job completes
    while (!done && changes < 60) begin
      if (changes % 2 == 0) begin
        make_homography(h, 6.0 + 3.0 * (changes + 1), 1.1, 32.0, 32.0, 60.0, 48.0);
        pose_write(.eye(LEFT), .h(h), .layer(0));
      end else begin
        layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGBA8), .base((changes % 4 == 1) ? TEX3 : TEX1),
                   .pitch(256), .w(48), .h(48), .border(32'h4020_1008));
      end
      changes++;
      run_frames(1);
      reg_read(env.caddr(2, C_RING_CONS), data);
      done = data[15:0] == 16'h1;
    end
    spanned = frames_of(0) - start_frame;
    note($sformatf("job done after %0d changes over %0d frames", changes, spanned));
    if (!done) begin
      env.check_fail("the rate-limited job did not complete");
      return;
    end
    if (changes < 2) begin
      env.check_fail($sformatf("the job spanned %0d frame commits, fewer than two", changes));
    end

    wb_check_done(2, 1, 64, 64, "capture job");
    void'(env.check_wb_image("capture job", start_cfg, FULL, RGBA8, 2, dst, 256, WB_GUARD));

    // the final scene must render differently, or the check above could not fail
    env.render_wb(start_cfg, FULL, RGBA8, 2, start_words, prot);
    env.render_wb(env.active_cfg[0], FULL, RGBA8, 2, end_words, prot);
    foreach (start_words[i]) begin
      differ += (start_words[i] != end_words[i]);
    end
    note($sformatf("%0d pixels differ between the start and the final scene", differ));
    if (differ == 0) begin
      env.check_fail("the changes left the writeback image unchanged");
    end

    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // Wait for the first burst of a job, which shows that it has started.
  task automatic wb_wait_start(input int ctx, input string what, output bit started);
    int r = wb_job_range[ctx];
    for (int poll = 0; poll < 4000 && wb_aws[r] == 0; poll++) begin
      wait_cycles(50);
    end
    started = wb_aws[r] != 0;
    if (!started) begin
      env.check_fail($sformatf("%s did not start", what));
    end else begin
      note($sformatf("%s started", what));
    end
  endtask

  // Two captures of eye 0 are held by rate-limited jobs, one of them shared by
  // a second job that started with nothing committed in between. A job that
  // starts after a further pose commit waits for a capture bank and then
  // renders the scene of its own start.
  task automatic test_wb_capture_banks();
    hmat_t h;
    ref_eye_t cfg_a;
    ref_eye_t cfg_b;
    ref_eye_t cfg_c;
    bit started;
    bit done;
    longint free_cycle;
    longint unsigned dst[8];
    watchdog_cycles = 2_500_000;

    for (int c = 2; c < 6; c++) begin
      dst[c] = WB_IMAGES + 64'(c) * 64'h10_0000;
    end
    wb_display_setup(64, 64, 1'b0);
    wb_job_ctx(2, 8'h72, NONSECURE, .rate(200), .depth(256), .out_cap(4));
    wb_job_ctx(3, 8'h73, NONSECURE, .rate(200), .depth(256), .out_cap(4));
    wb_job_ctx(4, 8'h74, NONSECURE);
    wb_job_ctx(5, 8'h75, NONSECURE);
    run_frames(1);

    note("capture A");
    cfg_a = env.active_cfg[0];
    wb_submit(2, LEFT, FULL, RGBA8, dst[2], 256, 16'h52);
    wb_wait_start(2, "job of ctx 2", started);
    if (!started) return;

    note("capture B, shared by two jobs");
    make_homography(h, 14.0, 1.0, 32.0, 32.0, 60.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    run_frames(1);
    cfg_b = env.active_cfg[0];
    wb_submit(3, LEFT, FULL, RGBA8, dst[3], 256, 16'h53);
    wb_submit(5, LEFT, HALF, RGB10A2, dst[5], 128, 16'h55);
    wb_wait_start(3, "job of ctx 3", started);
    if (!started) return;
    wb_wait_start(5, "job of ctx 5", started);
    if (!started) return;

    note("capture C waits for a bank");
    make_homography(h, -10.0, 1.2, 32.0, 32.0, 60.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    run_frames(1);
    cfg_c = env.active_cfg[0];
    wb_submit(4, LEFT, QUARTER, RGBA8, dst[4], 64, 16'h54);

    // every job completes, the waiting one last or nearly so
    wb_wait(2, 1, 800, done);
    if (done) wb_check_done(2, 1, 64, 64, "job of ctx 2");
    wb_wait(3, 1, 800, done);
    if (done) wb_check_done(3, 1, 64, 64, "job of ctx 3");
    wb_wait(5, 1, 800, done);
    if (done) wb_check_done(5, 1, 32, 32, "job of ctx 5");
    wb_wait(4, 1, 800, done);
    if (done) wb_check_done(4, 1, 16, 16, "job of ctx 4");
    void'(env.check_wb_image("job of ctx 2", cfg_a, FULL, RGBA8, 2, dst[2], 256, WB_GUARD));
    void'(env.check_wb_image("job of ctx 3", cfg_b, FULL, RGBA8, 3, dst[3], 256, WB_GUARD));
    void'(env.check_wb_image("job of ctx 5", cfg_b, HALF, RGB10A2, 5, dst[5], 128, WB_GUARD));
    void'(env.check_wb_image("job of ctx 4", cfg_c, QUARTER, RGBA8, 4, dst[4], 64, WB_GUARD));

    // the three scenes render differently, so each image names its capture
    begin
      int unsigned image_a[];
      int unsigned image_b[];
      int unsigned image_c[];
      bit prot[];
      int same = 0;
      env.render_wb(cfg_a, QUARTER, RGBA8, 4, image_a, prot);
      env.render_wb(cfg_b, QUARTER, RGBA8, 4, image_b, prot);
      env.render_wb(cfg_c, QUARTER, RGBA8, 4, image_c, prot);
      foreach (image_a[i]) begin
        same += (image_a[i] == image_c[i]) || (image_b[i] == image_c[i]);
      end
      note($sformatf("%0d of %0d pixels of capture C equal capture A or B", same, image_c.size()));
      if (same * 2 > image_c.size()) begin
        env.check_fail("the three captures are too alike to tell apart");
      end
    end

    // the third capture read nothing before a bank was free
    free_cycle = wb_irq_cycle[2];
    if (wb_irq_cycle[3] >= 0 && wb_irq_cycle[5] >= 0) begin
      longint b_free = (wb_irq_cycle[3] > wb_irq_cycle[5]) ? wb_irq_cycle[3] : wb_irq_cycle[5];
      if (free_cycle < 0 || b_free < free_cycle) begin
        free_cycle = b_free;
      end
    end
    env.checks_done++;
    note($sformatf("captures freed at cycle %0d, first read of ctx 4 at %0d", free_cycle,
                   wb_first_read.exists(8'h74) ? wb_first_read[8'h74] : -1));
    if (!wb_first_read.exists(8'h74) || free_cycle < 0 || wb_first_read[8'h74] <= free_cycle) begin
      env.check_fail("the job of ctx 4 read its layers before a capture bank of eye 0 was free");
    end

    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // ---------------------------------------------------------------------------
  // sharpen tests

  // Count channels of a frame at each rail.
  function automatic void sharp_rails(input int unsigned pix[], output int low, output int high);
    low = 0;
    high = 0;
    foreach (pix[i]) begin
      for (int c = 0; c < 3; c++) begin
        low += (chan(pix[i], c) == 0);
        high += (chan(pix[i], c) == 1023);
      end
    end
  endfunction

  // Identity, the default sharpen, a strong kernel that saturates at both
  // rails and extreme coefficients, a different kernel on each eye.
  task automatic test_sharp_kernels();
    int kernels[4][9];
    int shifts[4] = '{0, 4, 3, 9};
    string names[4] = '{"identity", "default", "strong", "extreme"};
    int unsigned pix[];
    int unsigned plain[];
    bit prot[];
    int low;
    int high;
    watchdog_cycles = 600_000;
    kernels[0] = SHARP_IDENTITY;
    kernels[1] = SHARP_DEFAULT;
    kernels[2] = SHARP_STRONG;
    kernels[3] = SHARP_EXTREME;

    two_eye_setup(1'b0);
    run_frames(1);
    env.render(0, env.active_cfg[0], plain, prot);

    for (int k = 0; k < 4; k++) begin
      int right = (k + 2) % 4;
      note($sformatf("kernel %s on eye 0, %s on eye 1", names[k], names[right]));
      env.sharpen(LEFT, kernels[k], shifts[k], 1'b1);
      env.sharpen(RIGHT, kernels[right], shifts[right], 1'b1);
      run_frames(2);
      check_frame(.eye(LEFT), .tol_lsb(TOL));
      check_frame(.eye(RIGHT), .tol_lsb(TOL));

      // the identity kernel equals the unsharpened output
      env.render(0, env.active_cfg[0], pix, prot);
      if (k == 0) begin
        env.checks_done++;
        foreach (pix[i]) begin
          if (pix[i] != plain[i]) begin
            env.check_fail($sformatf("identity kernel changes pixel %0d in the model", i));
            break;
          end
        end
      end
      if (k == 2) begin
        sharp_rails(pix, low, high);
        note($sformatf("strong kernel: %0d channels at 0, %0d at 1023", low, high));
        if (low == 0 || high == 0) begin
          env.check_fail("the strong kernel does not reach both rails");
        end
      end
    end
  endtask

  // A kernel written in the middle of a frame applies from the next frame,
  // never inside one.
  task automatic test_sharp_commit();
    ref_eye_t cfg;
    int unsigned pix_a[];
    int unsigned pix_b[];
    bit prot_a[];
    bit prot_b[];
    int current;
    int differ = 0;
    watchdog_cycles = 600_000;

    // Lift the read rate and cap of the setup, because a context held by its own
    // limits may leave its display late, which is not the subject here.
    single_layer_setup(64, 64, 7.0, 1.1);
    env.reg_write(env.caddr(0, C_RATE), 32'h1000_0000);
    env.reg_write(env.caddr(0, C_CAP), 32'h0000_2040);
    env.ctx_out_cap[0] = 64;
    env.sharpen(LEFT, SHARP_DEFAULT, 4, 1'b1);
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    cfg = env.active_cfg[0];
    env.render(0, cfg, pix_a, prot_a);
    cfg.sharp_k = SHARP_STRONG;
    cfg.sharp_shift = 3;
    env.render(0, cfg, pix_b, prot_b);
    foreach (pix_a[i]) begin
      differ += (pix_a[i] != pix_b[i]);
    end
    if (differ == 0) begin
      env.check_fail("both kernels give the same frame");
    end

    // write the new kernel while line 24 of a frame is sent
    while (sink0.line != 24) begin
      @(posedge clk);
    end
    current = frames_of(0);
    note($sformatf("new kernel written in line 24 of frame %0d", current));
    env.sharpen(LEFT, SHARP_STRONG, 3, 1'b1);
    apb_flush();

    run_frames(1);
    note("the frame in flight keeps the old kernel");
    void'(compare_frame(0, current, pix_a, prot_a, TOL));
    run_frames(2);
    note("the next frames take the new kernel");
    void'(compare_frame(0, current + 1, pix_b, prot_b, TOL));
    void'(compare_frame(0, current + 2, pix_b, prot_b, TOL));
  endtask

  // The protected tag of a sharpened pixel is the OR of its 3x3 window, at
  // the edges of a protected layer and at the panel edges.
  task automatic test_sharp_protected();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned pix[];
    bit plain[];
    bit sharp[];
    int plain_count = 0;
    int sharp_count = 0;
    int edge_count = 0;
    int wrong = 0;
    watchdog_cycles = 600_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    env.fill_texture(RGBA8, TEX1, 256, 48, 48, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE), .out_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h51), .prot(SECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    make_homography(h, 3.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));

    // one protected layer in the top-left corner, one in the bottom-right
    make_homography(h, 0.0, 1.0, 32.0, 32.0, 24.0, 24.0);
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .protect(1'b1), .border(32'hFF10_2030));
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(0), .y0(0), .x1(20), .y1(24));
    layer_bind(1, .eye(LEFT), .layer(2), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .protect(1'b1), .border(32'hFF10_2030));
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(40), .y0(36), .x1(64), .y1(64));
    env.sharpen(LEFT, SHARP_DEFAULT, 4, 1'b1);

    // the model's flags against a 3x3 OR worked here
    cfg = env.active_cfg[0];
    env.render(0, cfg, pix, sharp);
    cfg.sharp_en = 1'b0;
    env.render(0, cfg, pix, plain);
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        bit any = 1'b0;
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int sy = (y + dy < 0) ? 0 : (y + dy > 63) ? 63 : y + dy;
            int sx = (x + dx < 0) ? 0 : (x + dx > 63) ? 63 : x + dx;
            any |= plain[sy*64+sx];
          end
        end
        wrong += (any != sharp[y*64+x]);
        plain_count += plain[y*64+x];
        sharp_count += sharp[y*64+x];
        if (sharp[y*64+x] && (x == 0 || y == 0 || x == 63 || y == 63)) begin
          edge_count++;
        end
      end
    end
    env.checks_done++;
    note($sformatf("protected pixels: %0d unsharpened, %0d sharpened, %0d on the panel edges",
                   plain_count, sharp_count, edge_count));
    if (wrong != 0 || sharp_count <= plain_count || edge_count == 0) begin
      env.check_fail($sformatf("model protected window: %0d flags differ from the 3x3 OR", wrong));
    end

    note("non-secure display, sharpened");
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    note("non-secure display, sharpen off");
    env.sharpen(LEFT, SHARP_DEFAULT, 4, 1'b0);
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    note("secure display, sharpened");
    env.sharpen(LEFT, SHARP_DEFAULT, 4, 1'b1);
    env.set_disp_secure(1'b1);
    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // ---------------------------------------------------------------------------
  // YUV tests

  // Smooth planes, so the floating-point comparison measures arithmetic rather
  // than the rounding of sample positions on sharp edges.
  task automatic yuv_fill(input longint unsigned luma, input longint unsigned chroma,
                          input int pitch, input int width, input int height);
    real pi = 3.14159265358979;
    for (int j = 0; j < height; j++) begin
      for (int i = 0; i < width; i++) begin
        int value = int'(500.0 + 260.0 * $sin(2.0 * pi * i / 23.0) * $cos(2.0 * pi * j / 19.0)
                         + 4.0 * j);
        slr_tb_mem_pkg::write16(luma + longint'(j) * pitch + 2 * i, 16'(value << 6));
      end
    end
    for (int j = 0; j < (height + 1) / 2; j++) begin
      for (int i = 0; i < (width + 1) / 2; i++) begin
        int cb = int'(512.0 + 180.0 * $sin(2.0 * pi * (i + 0.7 * j) / 13.0));
        int cr = int'(512.0 + 150.0 * $cos(2.0 * pi * (i - j) / 11.0));
        slr_tb_mem_pkg::write32(chroma + longint'(j) * pitch + 4 * i,
                                (32'(cr) << 22) | (32'(cb) << 6));
      end
    end
  endtask

  // Write the scene, its planes and the frame of the design for the
  // floating-point comparison after the run.
  task automatic float_dump(input string label, input eye_e eye);
    string dir;
    string base;
    int unsigned seen[];
    if (!$value$plusargs("dump_dir=%s", dir)) begin
      dir = "build/sim";
    end
    base = {dir, "/", test_name, ".", label};
    if (!((eye == LEFT) ? sink0.get_frame(frames_of(0) - 1, seen) :
          sink1.get_frame(frames_of(1) - 1, seen))) begin
      env.check_fail("no frame to dump");
      return;
    end
    void'(slr_ref_scene_pkg::write_scene({base, ".scene"}, env.active_cfg[eye]));
    void'(slr_ref_scene_pkg::write_memory({base, ".mem"}, env.active_cfg[eye]));
    void'(slr_ref_scene_pkg::write_frame({base, ".hex"}, seen));
    if (slr_ref_scene_pkg::errors != 0) begin
      env.check_fail("the frame dump failed");
    end
    $display("float_case %s.scene %s.hex", base, base);
  endtask

  // A 45 x 37 YUV 4:2:0 layer over an RGBA8 layer, with its rectangle wider
  // than the texture so the right edge and the border are both sampled.
  task automatic test_yuv420(input bit sited);
    hmat_t h;
    localparam int WIDTH = 45;
    localparam int HEIGHT = 37;
    localparam int PITCH = 128;
    int bt601[9] = '{1192, 0, 1634, 1192, -401, -833, 1192, 2066, 0};
    int bt709[9] = '{1192, 0, 1836, 1192, -218, -546, 1192, 2163, 0};
    watchdog_cycles = 400_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    yuv_fill(YUV_LUMA, YUV_CHROMA, PITCH, WIDTH, HEIGHT);
    if (sited) begin
      env.yuv_setup(bt601, 64, 512, 1'b1, 1'b1);
    end else begin
      env.yuv_setup(bt709, 64, 512, 1'b0, 1'b0);
    end
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h60), .prot(NONSECURE), .out_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h61), .prot(NONSECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    make_homography(h, 0.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(YUV420), .base(YUV_LUMA), .pitch(PITCH),
               .w(WIDTH), .h(HEIGHT), .chroma(YUV_CHROMA), .border(32'hFF20_80E0));
    make_homography(h, sited ? -4.0 : 4.0, 0.9, 32.0, 32.0, WIDTH / 2.0, HEIGHT / 2.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(4), .y0(6), .x1(60), .y1(58));

    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    float_dump("frame", LEFT);
  endtask

  // ---------------------------------------------------------------------------

  task automatic run_wb_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_wb_scales": test_wb_scales();
      "top_wb_errors": test_wb_errors();
      "top_wb_reset_staged": test_wb_reset_staged();
      "top_wb_protected": test_wb_protected();
      "top_wb_capture": test_wb_capture();
      "top_wb_capture_banks": test_wb_capture_banks();
      "top_sharp_kernels": test_sharp_kernels();
      "top_sharp_commit": test_sharp_commit();
      "top_sharp_protected": test_sharp_protected();
      "top_yuv420": test_yuv420(1'b0);
      "top_yuv420_sited": test_yuv420(1'b1);
      default: found = 1'b0;
    endcase
  endtask
