// Display read path tests

  localparam longint unsigned READ_TEX_A = 40'h8A_0000_0000;
  localparam longint unsigned READ_TEX_B = 40'h8A_1000_0000;
  localparam longint unsigned READ_RING = 40'h8B_0000_0000;
  localparam longint unsigned READ_WB_DST = 40'h9A_0000_0000;

  // ---------------------------------------------------------------------------
  // sharpen across skipped row pairs

  localparam int SKIP_WIDTH = 64;
  localparam int SKIP_HEIGHT = 64;
  localparam int SKIP_STALL_LINE = 20;
  localparam int SKIP_STALL_LINES = 16;

  typedef enum int {
    ROW_SENT,
    ROW_FILLED,
    ROW_PARTIAL
  } row_kind_e;

  // Classify each row of a held frame by its beats of underrun fill.
  function automatic void skip_rows_of(input int unsigned seen[], input int width, input int height,
                                       output row_kind_e kind[], output int fills[]);
    kind = new[height];
    fills = new[height];
    for (int y = 0; y < height; y++) begin
      fills[y] = 0;
      for (int x = 0; x < width; x += 2) begin
        if (seen[y * width + x] == env.underrun_color && seen[y * width + x + 1] == env.underrun_color) begin
          fills[y]++;
        end
      end
      kind[y] = (fills[y] == 0) ? ROW_SENT : (fills[y] == width / 2) ? ROW_FILLED : ROW_PARTIAL;
    end
  endfunction

  // Start cycle of row y of a frame as the line monitor saw it, 0 if it was not seen.
  function automatic longint unsigned skip_row_start(input int eye, input int frame, input int y);
    foreach (iso_line_start[eye][i]) begin
      if (iso_line_frame[eye][i] == frame && iso_line_index[eye][i] == y) begin
        return iso_line_start[eye][i];
      end
    end
    return 0;
  endfunction

  // Count the pixels of row y that differ from a model frame, leaving out beats of fill.
  function automatic int skip_row_misses(input int unsigned seen[], input int unsigned model[],
                                         input int width, input int y);
    int misses = 0;
    for (int x = 0; x < width; x += 2) begin
      int i = y * width + x;
      if (seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color) begin
        continue;
      end
      misses += (seen[i] != model[i]) + (seen[i + 1] != model[i + 1]);
    end
    return misses;
  endfunction

  // Count the pixels of row y that differ from both model frames, leaving out beats of fill.
  function automatic int skip_row_misses_either(input int unsigned seen[], input int unsigned first[],
                                                input int unsigned second[], input int width,
                                                input int y);
    int misses = 0;
    for (int x = 0; x < width; x += 2) begin
      int i = y * width + x;
      if (seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color) begin
        continue;
      end
      for (int k = 0; k < 2; k++) begin
        misses += (seen[i + k] != first[i + k]) && (seen[i + k] != second[i + k]);
      end
    end
    return misses;
  endfunction

  task automatic test_skip_sharpen();
    hmat_t h;
    int kernel[9] = '{-1, -2, -1, -2, 16, -2, -1, -2, -1};
    int unsigned plain_pix[];
    int unsigned skip_pix[];
    int unsigned alt_pix[];
    int unsigned right_pix[];
    int unsigned seen[];
    bit plain_prot[];
    bit skip_prot[];
    bit alt_prot[];
    bit right_prot[];
    bit skipped[];
    bit alt_skipped[];
    row_kind_e kind[];
    int fills[];
    longint unsigned released;
    longint unsigned stall_start;
    longint unsigned line_time = 0;
    int stall_frame;
    int slice_starts = 0;
    int first_after = -1;
    int skipped_pairs = 0;
    int late_rows = 0;
    int partial_rows = 0;
    int bad_rows = 0;
    int replicated_rows = 0;
    int late_pair_rows = 0;
    int stall_released;
    string map = "";
    watchdog_cycles = 900_000;

    // eye 0 thrashes its two ways, so a stall of its reads stalls its display
    panel_setup(SKIP_WIDTH, SKIP_HEIGHT);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.fill_texture(RGBA8, READ_TEX_A, 512, 128, 128, 0);
    env.fill_texture(RGBA8, READ_TEX_B, 256, 48, 48, 0);
    // Cap eye 0's misses, or its held fills take every MSHR and eye 1 underruns as well.
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h70), .prot(NONSECURE), .out_cap(128),
             .mshr_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h71), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(READ_TEX_A), .pitch(512), .w(128),
               .h(128));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(READ_TEX_B), .pitch(256), .w(48),
               .h(48));
    make_homography(h, 3.0, 2.0, 32.0, 32.0, 64.0, 64.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -4.0, 0.7, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(RIGHT), .h(h));
    env.sharpen(LEFT, kernel, 2, 1'b1);
    env.sharpen(RIGHT, kernel, 2, 1'b1);
    mem.set_latency(40, 80);
    sink_timing(173, 450, 1200);
    iso_track_lines = 1'b1;

    // two clean frames
    run_frames(2);
    void'(env.render_frame(0, 1, env.active_cfg[0], plain_pix, plain_prot));
    void'(env.render_frame(1, 1, env.active_cfg[1], right_pix, right_prot));
    void'(compare_frame(0, 1, plain_pix, plain_prot, TOL));
    void'(compare_frame(1, 1, right_pix, right_prot, TOL));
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

    // stall eye 0's reads for many line times in the middle of a frame
    stall_frame = frames_of(0);
    while (!(sink0.line >= SKIP_STALL_LINE && int'(sink0.state) == ISO_SINK_ACTIVE)) begin
      @(posedge clk);
    end
    stall_start = cycle;
    note($sformatf("holding eye 0's texture reads at line %0d for %0d line times", sink0.line,
                   SKIP_STALL_LINES));
    slr_tb_mem_pkg::add_hold_range(READ_TEX_A, READ_TEX_A + 512 * 129 - 1);
    wait_cycles(SKIP_STALL_LINES * int'(line_time));
    slr_tb_mem_pkg::release_holds();
    released = cycle;
    note($sformatf("released %0d held reads", mem.outstanding_reads()));
    iso_wait_frames(0, stall_frame + 2);
    iso_wait_frames(1, stall_frame + 2);
    if (!sink0.get_frame(stall_frame, seen)) begin
      env.check_fail($sformatf("frame %0d of eye 0 is not held", stall_frame));
      return;
    end

    // rows wholly filled in pairs are the skipped ones
    skip_rows_of(seen, SKIP_WIDTH, SKIP_HEIGHT, kind, fills);
    skipped = new[SKIP_HEIGHT];
    for (int p = 0; p < SKIP_HEIGHT / 2; p++) begin
      bit whole = kind[2 * p] == ROW_FILLED && kind[2 * p + 1] == ROW_FILLED;
      skipped[2 * p] = whole;
      skipped[2 * p + 1] = whole;
      skipped_pairs += whole;
    end
    for (int y = 0; y < SKIP_HEIGHT; y++) begin
      string mark = ".";
      if (skipped[y]) begin
        mark = "S";
      end else if (kind[y] == ROW_FILLED) begin
        mark = "F";
      end else if (kind[y] == ROW_PARTIAL) begin
        mark = "p";
      end
      map = {map, mark};
      if (y % SLICE_LINES == SLICE_LINES - 1) begin
        map = {map, " "};
      end
    end
    for (int y = 0; y < SKIP_HEIGHT; y++) begin
      longint unsigned start = skip_row_start(0, stall_frame, y);
      if (y % SLICE_LINES == 0 && start > stall_start && start < released) begin
        slice_starts++;
      end
    end
    note($sformatf("frame %0d of eye 0 by row (S skipped pair, F filled, p partly filled): %s",
                   stall_frame, map));
    note($sformatf("%0d row pairs skipped, %0d slice starts passed during the stall", skipped_pairs,
                   slice_starts));

    // The first row sent after the stall's filled rows may follow a row pair that was issued
    // before the stall and arrived late. That row pair was not skipped, so the row may also
    // match the model with that pair's rows in place.
    for (int y = SKIP_STALL_LINE; y < SKIP_HEIGHT; y++) begin
      if (kind[y] != ROW_SENT && first_after < 0) begin
        first_after = -2;
      end else if (kind[y] == ROW_SENT && first_after == -2) begin
        first_after = y;
      end
    end
    alt_skipped = skipped;
    if (first_after > 0 && first_after % 2 == 0 && skipped[first_after - 1]) begin
      alt_skipped[first_after - 1] = 1'b0;
      alt_skipped[first_after - 2] = 1'b0;
    end

    // Each model shows the slots released in the stalled frame in their owners' fill colours.
    stall_released = env.render_frame(0, stall_frame, env.active_cfg[0], plain_pix, plain_prot);
    void'(env.render_frame_skip(0, stall_frame, env.active_cfg[0], skipped, skip_pix, skip_prot));
    void'(env.render_frame_skip(0, stall_frame, env.active_cfg[0], alt_skipped, alt_pix, alt_prot));

    // check every row of the stalled frame
    env.checks_done++;
    for (int y = 0; y < SKIP_HEIGHT; y++) begin
      longint unsigned start = skip_row_start(0, stall_frame, y);
      int misses;
      if (start == 0) begin
        env.check_fail($sformatf("row %0d of frame %0d was not seen by the line monitor", y,
                                 stall_frame));
        continue;
      end
      if (y < 2 && kind[y] != ROW_SENT) begin
        env.check_fail($sformatf("row %0d of the frame's first row pair has %0d fill beats", y,
                                 fills[y]));
      end

      // no fill once the recovery bound has passed
      if (kind[y] != ROW_SENT && start > released + longint'(2 + slice_starts) * line_time) begin
        late_rows++;
        env.check_fail($sformatf("row %0d starts %0d cycles after the release with %0d fill beats (bound %0d line times)",
                                 y, start - released, fills[y], 2 + slice_starts));
      end

      // fill that starts after the release takes whole lines
      if (kind[y] == ROW_PARTIAL) begin
        partial_rows++;
        if (start > released + line_time) begin
          env.check_fail($sformatf("row %0d starts %0d cycles after the release and is only partly filled (%0d of %0d beats)",
                                   y, start - released, fills[y], SKIP_WIDTH / 2));
        end
      end
      if (kind[y] == ROW_FILLED) begin
        continue;
      end

      // Sent pixels equal the model of the skipped row pairs. A partly filled row is one whose
      // row pairs arrived while it was scanned, so its pixels may come from either model.
      misses = (kind[y] == ROW_PARTIAL) ?
          skip_row_misses_either(seen, skip_pix, plain_pix, SKIP_WIDTH, y) :
          skip_row_misses(seen, skip_pix, SKIP_WIDTH, y);
      if (misses != 0 && y == first_after && skip_row_misses(seen, alt_pix, SKIP_WIDTH, y) == 0) begin
        note($sformatf("row %0d follows a row pair that was issued before the stall and arrived late",
                       y));
        late_pair_rows++;
        misses = 0;
      end
      if (misses != 0) begin
        bad_rows++;
        env.check_fail($sformatf("row %0d (%s): %0d pixels differ from the model with %0d skipped row pairs (%0d from the model without skips, %s)",
                                 y, kind[y] == ROW_SENT ? "sent" : "partly filled", misses,
                                 skipped_pairs, skip_row_misses(seen, plain_pix, SKIP_WIDTH, y),
                                 (y > 0 && skipped[y - 1]) ? "row above skipped" :
                                 (y + 1 < SKIP_HEIGHT && skipped[y + 1]) ? "row below skipped" :
                                 "no skipped neighbour"));
      end else if (kind[y] == ROW_SENT && skip_row_misses(seen, plain_pix, SKIP_WIDTH, y) != 0) begin
        replicated_rows++;
      end
    end
    note($sformatf("stalled frame: %0d rows differ, %0d sent rows show a replicated edge, %0d partly filled, %0d filled after the bound",
                   bad_rows, replicated_rows, partial_rows, late_rows));
    // A stall that the lead floor releases keeps the display whole, which leaves nothing to skip.
    if (skipped_pairs == 0 && stall_released == 0) begin
      env.check_fail("the stall skipped no row pair");
    end else if (skipped_pairs == 0) begin
      env.target_miss("case_not_reached",
                      $sformatf("the lead floor released %0d slots of the stalled frame, so no row pair was skipped",
                                stall_released));
    end
    if (replicated_rows == 0) begin
      env.target_miss("case_not_reached",
                      "no sent row shows an edge replicated for a skipped row pair, so the rule was not exercised");
    end

    // the next frame and the other eye are whole and exact
    void'(env.render_frame(0, stall_frame + 1, env.active_cfg[0], plain_pix, plain_prot));
    void'(compare_frame(0, stall_frame + 1, plain_pix, plain_prot, TOL));
    void'(env.render_frame(1, stall_frame, env.active_cfg[1], right_pix, right_prot));
    void'(compare_frame(.eye(1), .frame(stall_frame), .exp_pix(right_pix), .exp_prot(right_prot),
                        .tol_lsb(TOL), .fill_tag("underrun")));
    void'(env.render_frame(1, stall_frame + 1, env.active_cfg[1], right_pix, right_prot));
    void'(compare_frame(1, stall_frame + 1, right_pix, right_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // a read that never returns beside an idle best-effort context

  localparam bit [7:0] HUNG_SID0 = 8'h20;
  localparam bit [7:0] HUNG_SID1 = 8'h21;
  localparam bit [7:0] HUNG_SID2 = 8'h22;
  localparam int HUNG_CPU = 100;
  localparam int HUNG_WD_US = 1000;
  localparam int unsigned HUNG_FILL0 = 32'hFF20_C040;

  int unsigned hung_be_reads = 0;
  int unsigned hung_be_bad_ids = 0;
  int unsigned hung_be_early = 0;
  bit          hung_be_watch = 1'b0;
  bit          hung_job_sent = 1'b0;

  always @(posedge clk) begin
    if (rst_n && hung_be_watch && arvalid && arready && aruser == HUNG_SID2) begin
      hung_be_reads++;
      if (!hung_job_sent) begin
        hung_be_early++;
      end
      if (arid != 4'd2) begin
        hung_be_bad_ids++;
        if (hung_be_bad_ids <= 5) begin
          $display("ERROR hung read: best-effort read 0x%010h of ctx 2 on ID %0d", araddr, arid);
        end
      end
    end
  end

  task automatic test_iso_hung_read();
    hmat_t h;
    int unsigned exp_pix[];
    bit exp_prot[];
    ref_eye_t cfg;
    logic [31:0] status;
    logic [31:0] code;
    bit done;
    bit seen;
    int held;
    int frame;
    longint unsigned job_cycle;
    longint unsigned done_cycle;
    longint unsigned halt_cycle;
    longint unsigned row = READ_TEX_A + 40 * 384;
    watchdog_cycles = 900_000;

    panel_setup(64, 64);
    env.reg_write(env.gaddr(G_CYCLES_PER_US), HUNG_CPU);
    env.bg_color(LEFT, pix_word(30, 60, 90));
    env.bg_color(RIGHT, pix_word(90, 60, 30));
    env.fill_texture(RGBA8, READ_TEX_A, 384, 80, 80, 0);
    env.fill_texture(RGBA8, READ_TEX_B, 256, 48, 48, 2);
    ctx_open(0, .ways(8'b0000_0011), .sid(HUNG_SID0), .prot(NONSECURE), .fill(HUNG_FILL0),
             .watchdog_us(HUNG_WD_US));
    ctx_open(1, .ways(8'b0000_1100), .sid(HUNG_SID1), .prot(NONSECURE), .watchdog_us(HUNG_WD_US));
    ctx_open(2, .ways(8'b1111_0000), .sid(HUNG_SID2), .prot(NONSECURE), .best_effort(1'b1),
             .watchdog_us(HUNG_WD_US));
    env.ring_setup(2, READ_RING, 2);
    for (int c = 0; c < 3; c++) begin
      env.reg_write(env.caddr(c, C_IRQ_ENABLE), 32'h7);
    end
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(READ_TEX_A), .pitch(384), .w(80),
               .h(80));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(READ_TEX_B), .pitch(256), .w(48),
               .h(48));
    make_homography(h, 4.0, 1.2, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -4.0, 0.7, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(RIGHT), .h(h));
    sink_timing(173, 450, 1200);
    hung_be_watch = 1'b1;

    // hold every read of two texel rows of eye 0's layer
    slr_tb_mem_pkg::add_hold_range(row + 128, row + 191);
    slr_tb_mem_pkg::add_hold_range(row + 384 + 128, row + 384 + 191);
    note("reads of texel rows 40 and 41, columns 32 to 47, of ctx 0's layer never return");
    run_frames(1);
    held = mem.outstanding_user[HUNG_SID0];
    note($sformatf("after frame 0: %0d reads of ctx 0 outstanding, %0d of ctx 2 issued", held,
                   hung_be_reads));
    env.checks_done++;
    if (held == 0) begin
      env.check_fail("no read of ctx 0 is held, so the hang was not made");
    end

    // the idle best-effort context starts a writeback of eye 1
    hung_job_sent = 1'b1;
    job_submit(2, .kind(WRITEBACK), .dst(READ_WB_DST), .scale(FULL), .eye(RIGHT), .fmt(RGBA8),
               .pitch(256));
    apb_flush();
    job_cycle = cycle;
    iso_wait_job(2, 1, 300_000, done);
    done_cycle = cycle;
    env.checks_done++;
    if (!done) begin
      reg_read(env.caddr(2, C_STATUS), status);
      env.check_fail($sformatf("the job of ctx 2 did not complete in 300000 cycles (C_STATUS 0x%0h, %0d reads)",
                               status, hung_be_reads));
    end else begin
      note($sformatf("job of ctx 2 done %0d cycles after its doorbell, %0d reads all on ID 2 unless reported",
                     done_cycle - job_cycle, hung_be_reads));
      env.check_writeback(RIGHT, READ_WB_DST, 256, RGBA8);
    end
    void'(env.render_frame(1, frames_of(1) - 1, env.active_cfg[1], exp_pix, exp_prot));
    void'(compare_frame(1, frames_of(1) - 1, exp_pix, exp_prot, TOL));
    if (hung_be_early != 0) begin
      env.check_fail($sformatf("ctx 2 read %0d bursts before its job", hung_be_early));
    end
    if (hung_be_reads == 0 || hung_be_bad_ids != 0) begin
      env.check_fail($sformatf("ctx 2 made %0d reads, %0d of them off its reserved ID 2",
                               hung_be_reads, hung_be_bad_ids));
    end

    // the hung context's watchdog halts it alone
    iso_wait_irq(0, 400_000, seen);
    halt_cycle = cycle;
    env.checks_done++;
    if (!seen) begin
      env.check_fail("ctx 0 did not halt with a read that never returns and its watchdog on");
    end else begin
      note($sformatf("ctx 0 interrupt at cycle %0d, %0d cycles after the job completed", halt_cycle,
                     longint'(halt_cycle) - longint'(done_cycle)));
    end
    iso_expect(env.caddr(0, C_STATUS), 32'h3, 32'h3, "ctx 0 C_STATUS");
    iso_expect(env.caddr(0, C_FAULT_CODE), 32'(FAULT_WD_READ), 32'hF, "ctx 0 C_FAULT_CODE");
    for (int c = 1; c < 3; c++) begin
      reg_read(env.caddr(c, C_STATUS), status);
      reg_read(env.caddr(c, C_FAULT_CODE), code);
      env.checks_done++;
      note($sformatf("ctx %0d: C_STATUS 0x%0h, C_FAULT_CODE 0x%0h", c, status, code));
      if (status[1] || code[3:0] != 0) begin
        env.check_fail($sformatf("ctx %0d faulted beside the hung ctx 0 (C_STATUS 0x%0h, code %0d)",
                                 c, status, code[3:0]));
      end
    end

    // eye 0 shows ctx 0's fill colour from the next frame on, and eye 1 is untouched
    frame = frames_of(0) + 2;
    iso_wait_frames(0, frame + 1);
    iso_wait_frames(1, frame + 1);
    cfg = env.active_cfg[0];
    cfg.ctx_halted[0] = 1'b1;
    void'(env.render_frame(0, frame, cfg, exp_pix, exp_prot));
    void'(compare_frame(0, frame, exp_pix, exp_prot, TOL));
    void'(env.render_frame(1, frame, env.active_cfg[1], exp_pix, exp_prot));
    void'(compare_frame(1, frame, exp_pix, exp_prot, TOL));
    note($sformatf("%0d reads of ctx 0 still held at the end", mem.outstanding_user[HUNG_SID0]));
  endtask

  // ---------------------------------------------------------------------------
  // test selection

  task automatic run_read_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_skip_sharpen": test_skip_sharpen();
      "top_iso_hung_read": test_iso_hung_read();
      default: found = 1'b0;
    endcase
  endtask
