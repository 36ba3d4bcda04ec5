// Sylvite-LSR measurement and fault-containment testbench

module tb_perf;
  `include "slr_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // slice latency probe

  localparam int LATENCY_TARGET = 300;

  typedef struct {
    int              eye;
    int              frame;
    int              y;
    longint unsigned issued;
    int unsigned     reads;
    int unsigned     wb_bursts;
  } slice_start_t;

  typedef struct {
    int eye;
    int frame;
    int y;
    int cycles;
    int reads;
    int unsigned wb_bursts;
  } slice_latency_t;

  bit             probe_on = 1'b0;
  bit [7:0]       eye_sid[2] = '{8'h00, 8'h00};
  int             wb_watch_sid = -1;
  int             slice_frame[2] = '{-1, -1};
  int             slice_count[2] = '{0, 0};
  int             slice_last_y[2] = '{-1, -1};
  slice_start_t   slice_pending[2][$];
  slice_latency_t slice_results[$];

  function automatic void slice_begin(input int eye, input int y);
    slice_start_t start;
    if (y == 0) begin
      slice_frame[eye]++;
    end
    start.eye = eye;
    start.frame = slice_frame[eye];
    start.y = y;
    start.issued = cycle;
    start.reads = mem.reads_of_user[eye_sid[eye]];
    if (wb_watch_sid >= 0) begin
      start.wb_bursts = mem.reads_of_user[wb_watch_sid] + mem.writes_of_user[wb_watch_sid];
    end
    slice_pending[eye].push_back(start);
    slice_count[eye]++;
    slice_last_y[eye] = y;
  endfunction

  function automatic void slice_end(input int eye, input int y);
    slice_start_t start;
    slice_latency_t result;
    if (slice_pending[eye].size() == 0) begin
      env.check_fail($sformatf("eye %0d row %0d left sharpen with no slice start seen", eye, y));
      return;
    end
    if (slice_pending[eye][0].y != y) begin
      env.check_fail($sformatf("eye %0d row %0d left sharpen while slice %0d was pending", eye, y,
                               slice_pending[eye][0].y));
      return;
    end
    start = slice_pending[eye].pop_front();
    result.eye = eye;
    result.frame = start.frame;
    result.y = y;
    result.cycles = int'(cycle - start.issued);
    result.reads = int'(mem.reads_of_user[eye_sid[eye]] - start.reads);
    result.wb_bursts = start.wb_bursts;
    slice_results.push_back(result);
    note($sformatf("slice eye %0d frame %0d y %0d: first pixel %0d cycles after its first slot, %0d reads of the eye meanwhile",
                   eye, result.frame, y, result.cycles, result.reads));
  endfunction

  // catch the first slot of each slice
  always @(posedge clk) begin
    if (rst_n && probe_on && u_dut.slot_valid && u_dut.slot_ready && u_dut.slot.first &&
        !u_dut.slot.be && u_dut.slot.x == '0 && u_dut.slot.y[3:0] == 4'd0) begin
      slice_begin(int'(u_dut.slot.eye), int'(u_dut.slot.y));
    end
  end

  // catch the first pixel of each slice toward the line FIFO
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_row_probe
    always @(posedge clk) begin
      if (rst_n && probe_on && u_dut.rows_valid[e] && u_dut.rows_ready[e] &&
          u_dut.rows[e].x == '0 && u_dut.rows[e].row_valid[1] && u_dut.rows[e].y[3:0] == 4'd0) begin
        slice_end(e, int'(u_dut.rows[e].y));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // read traffic counters

  bit              bytes_on = 1'b0;
  longint unsigned r_bytes = 0;
  longint unsigned ar_bytes = 0;

  always @(posedge clk) begin
    if (rst_n && bytes_on) begin
      if (rvalid && rready) begin
        r_bytes += AXI_DATA_W / 8;
      end
      if (arvalid && arready) begin
        ar_bytes += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // texel cache and read master probes

  // Every counter below reads the cache and the read master through these
  // names only, so a reworked cache needs only this block repointed.
  localparam int PROBE_LINE_W = slr_tcache_pkg::LINE_W;
  localparam int PROBE_BANK_W = slr_tcache_pkg::BANK_W;
  localparam int PROBE_COUNT_W = slr_tcache_pkg::MSHR_W + 1;

  // slots into and quads out of the cache
  logic                                        probe_in_valid;
  logic                                        probe_in_ready;
  logic                                        probe_in_be;
  logic                                        probe_in_eye;
  int                                          probe_in_y;
  logic                                        probe_out_valid;
  logic                                        probe_out_ready;
  logic [NUM_EYES-1:0]                         probe_head_valid;
  logic [NUM_EYES-1:0]                         probe_head_ready;

  assign probe_in_valid = u_dut.pdiv_valid;
  assign probe_in_ready = u_dut.pdiv_ready;
  assign probe_in_be = u_dut.pdiv_out.slot.be;
  assign probe_in_eye = u_dut.pdiv_out.slot.eye;
  assign probe_in_y = int'(u_dut.pdiv_out.slot.y);
  assign probe_out_valid = u_dut.tex_valid;
  assign probe_out_ready = u_dut.tex_ready;
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_head_probe
    assign probe_head_valid[e] = u_dut.u_tcache.head_valid[e];
    assign probe_head_ready[e] = u_dut.u_tcache.u_out.ready[e];
  end

  // compare stage
  logic                                        probe_look_valid;
  logic                                        probe_look_ready;
  logic                                        probe_look_finish;
  logic                                        probe_look_park;
  logic                                        probe_look_be;
  int                                          probe_look_ctx;
  logic                                        probe_look_behind;
  logic                                        probe_look_go;
  logic                                        probe_look_no_way;
  int                                          probe_look_misses;
  int                                          probe_look_room;
  int                                          probe_look_offers;
  logic                                        probe_pass_waiting;
  logic                                        probe_retry_full;

  assign probe_look_valid = u_dut.u_tcache.u_tags.valid_r;
  assign probe_look_ready = u_dut.u_tcache.u_tags.o_ready;
  assign probe_look_finish = u_dut.u_tcache.u_tags.finish;
  assign probe_look_park = u_dut.u_tcache.u_tags.park;
  assign probe_look_be = u_dut.u_tcache.u_tags.pass_r.slot.be;
  assign probe_look_ctx = int'(u_dut.u_tcache.u_tags.ctx);
  assign probe_look_behind = u_dut.u_tcache.u_tags.behind;
  assign probe_look_go = u_dut.u_tcache.u_tags.go;
  assign probe_look_no_way = (u_dut.u_tcache.u_tags.want & ~u_dut.u_tcache.u_tags.hit
                              & ~u_dut.u_tcache.u_tags.victim_found) != '0;
  assign probe_look_misses = $countones(u_dut.u_tcache.u_tags.miss_ready);
  assign probe_look_room = int'(u_dut.u_tcache.u_tags.room);
  assign probe_look_offers = int'(u_dut.u_tcache.u_tags.i_mshr_offers);
  assign probe_pass_waiting = u_dut.u_tcache.lookup_valid;
  assign probe_retry_full = u_dut.u_tcache.retry_full;

  // MSHR counts, allocations and completed lines
  logic [NUM_CTX-1:0][PROBE_COUNT_W-1:0]       probe_mshr_count;
  logic [PROBE_COUNT_W-1:0]                    probe_mshr_be_count;
  logic [NUM_CTX-1:0]                          probe_limited;
  logic [TC_BANKS-1:0]                         probe_alloc;
  logic [TC_BANKS-1:0][PROBE_LINE_W-1:0]       probe_alloc_line;
  logic [TC_BANKS-1:0]                         probe_alloc_rt;
  logic                                        probe_done_valid;
  logic [PROBE_BANK_W-1:0]                     probe_done_bank;
  logic [PROBE_LINE_W-1:0]                     probe_done_line;

  assign probe_mshr_count = u_dut.u_tcache.mshr_count;
  assign probe_mshr_be_count = u_dut.u_tcache.mshr_be_count;
  assign probe_limited = u_dut.u_tcache.limited_r;
  assign probe_alloc = u_dut.u_tcache.u_tags.o_alloc;
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_alloc_probe
    assign probe_alloc_line[b] = u_dut.u_tcache.u_tags.o_alloc_info[b].line;
    assign probe_alloc_rt[b] = u_dut.u_tcache.u_tags.o_alloc_info[b].rt;
  end
  assign probe_done_valid = u_dut.u_tcache.done_valid;
  assign probe_done_bank = u_dut.u_tcache.done_bank;
  assign probe_done_line = u_dut.u_tcache.done_line;

  // read master queue heads
  logic [NUM_CTX-1:0]                          probe_rd_queued;
  logic                                        probe_rd_issue;
  int                                          probe_rd_issue_ctx;
  logic [NUM_CTX-1:0]                          probe_rd_bucket_ok;
  logic [NUM_CTX-1:0]                          probe_rd_cap_ok;
  logic [NUM_CTX-1:0]                          probe_rd_id_ok;
  logic                                        probe_rd_ar_free;

  assign probe_rd_queued = u_dut.u_axi_rd.q_valid;
  assign probe_rd_issue = u_dut.u_axi_rd.issue;
  assign probe_rd_issue_ctx = int'(u_dut.u_axi_rd.issue_ctx);
  assign probe_rd_bucket_ok = u_dut.u_axi_rd.bucket_ok;
  assign probe_rd_cap_ok = u_dut.u_axi_rd.cap_ok;
  assign probe_rd_id_ok = u_dut.u_axi_rd.id_ok;
  assign probe_rd_ar_free = u_dut.u_axi_rd.ar_free;

  // ---------------------------------------------------------------------------
  // lookup and read stall counters

  typedef enum int {
    STALL_TAKEN,
    STALL_EMPTY,
    STALL_RETRY_FULL,
    STALL_BEHIND,
    STALL_QUEUE,
    STALL_NO_WAY,
    STALL_MSHR_ROOM,
    STALL_MSHR_OFFER,
    STALL_OTHER,
    STALL_KINDS
  } stall_e;

  typedef enum int {
    READ_ISSUED,
    READ_BUCKET,
    READ_CAP,
    READ_ID,
    READ_AR,
    READ_OTHER,
    READ_KINDS
  } read_wait_e;

  bit              stall_on = 1'b0;
  longint unsigned stall_cnt[STALL_KINDS];
  longint unsigned read_cnt[NUM_CTX][READ_KINDS];
  longint unsigned out_blocked = 0;
  longint unsigned room_stall_ctx[NUM_CTX];
  longint unsigned lead_low_cycles[NUM_EYES];
  longint unsigned limited_cycles[NUM_CTX];
  longint unsigned mshr_sum[NUM_CTX];
  longint unsigned out_waiting[NUM_EYES];

  // first reason of the compare stage not to finish its pass
  function automatic stall_e stall_kind();
    if (probe_look_valid && probe_look_ready) return STALL_TAKEN;
    if (!probe_look_valid) return (probe_pass_waiting && probe_retry_full) ? STALL_RETRY_FULL
        : STALL_EMPTY;
    if (probe_look_behind) return STALL_BEHIND;
    if (!probe_look_go) return STALL_QUEUE;
    if (probe_look_no_way) return STALL_NO_WAY;
    if (probe_look_misses > probe_look_room) return STALL_MSHR_ROOM;
    if (probe_look_misses > probe_look_offers) return STALL_MSHR_OFFER;
    return STALL_OTHER;
  endfunction

  // what holds the head read of a context at the read master
  function automatic read_wait_e read_kind(input int ctx);
    if (probe_rd_issue && probe_rd_issue_ctx == ctx) return READ_ISSUED;
    if (!probe_rd_bucket_ok[ctx]) return READ_BUCKET;
    if (!probe_rd_cap_ok[ctx]) return READ_CAP;
    if (!probe_rd_id_ok[ctx]) return READ_ID;
    if (!probe_rd_ar_free) return READ_AR;
    return READ_OTHER;
  endfunction

  // sort every cycle of the compare stage by its first reason not to finish
  always @(posedge clk) begin
    if (rst_n && stall_on) begin
      stall_e kind;

      kind = stall_kind();
      stall_cnt[kind]++;
      if (kind == STALL_MSHR_ROOM) begin
        room_stall_ctx[probe_look_ctx]++;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (u_dut.lead_low[e]) lead_low_cycles[e]++;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (probe_limited[c]) limited_cycles[c]++;
        mshr_sum[c] += probe_mshr_count[c];
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (probe_rd_queued[c]) begin
          read_cnt[c][read_kind(c)]++;
        end
      end

      if (probe_out_valid && !probe_out_ready) begin
        out_blocked++;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (probe_head_valid[e] && !probe_head_ready[e]) begin
          out_waiting[e]++;
        end
      end
    end
  end

  function automatic void stall_clear();
    foreach (stall_cnt[k]) stall_cnt[k] = 0;
    foreach (read_cnt[c, k]) read_cnt[c][k] = 0;
    out_blocked = 0;
    foreach (room_stall_ctx[c]) room_stall_ctx[c] = 0;
    foreach (lead_low_cycles[e]) lead_low_cycles[e] = 0;
    foreach (limited_cycles[c]) limited_cycles[c] = 0;
    foreach (mshr_sum[c]) mshr_sum[c] = 0;
    foreach (out_waiting[e]) out_waiting[e] = 0;
  endfunction

  function automatic void stall_report(input int ctx_a, input int ctx_b);
    $display("compare stage cycles: taken %0d, no pass %0d, retry buffer full %0d, behind retry %0d",
             stall_cnt[STALL_TAKEN], stall_cnt[STALL_EMPTY], stall_cnt[STALL_RETRY_FULL],
             stall_cnt[STALL_BEHIND]);
    $display("compare stage stalls: queue %0d, set without a free way %0d, MSHR room %0d, MSHR offer %0d, other %0d",
             stall_cnt[STALL_QUEUE], stall_cnt[STALL_NO_WAY], stall_cnt[STALL_MSHR_ROOM],
             stall_cnt[STALL_MSHR_OFFER], stall_cnt[STALL_OTHER]);
    $display("lead below the floor: eye 0 %0d, eye 1 %0d cycles", lead_low_cycles[0],
             lead_low_cycles[1]);
    foreach (read_cnt[c]) begin
      if (c == ctx_a || c == ctx_b) begin
        $display("ctx %0d: MSHR room stalls %0d, limited %0d cycles, mean MSHRs held %0.1f", c,
                 room_stall_ctx[c], limited_cycles[c],
                 real'(mshr_sum[c]) / real'(stall_cnt.sum() + 1));
        $display("ctx %0d head read cycles: issued %0d, bucket %0d, cap %0d, ID list %0d, AR backpressure %0d, arbitration %0d",
                 c, read_cnt[c][READ_ISSUED], read_cnt[c][READ_BUCKET], read_cnt[c][READ_CAP],
                 read_cnt[c][READ_ID], read_cnt[c][READ_AR], read_cnt[c][READ_OTHER]);
      end
    end
    $display("output: blocked by the filter %0d cycles, eye queue heads waiting on lines %0d and %0d cycles",
             out_blocked, out_waiting[0], out_waiting[1]);
  endfunction

  // ---------------------------------------------------------------------------
  // helpers

  localparam longint unsigned TEX0 = 40'h80_0000_0000;
  localparam longint unsigned TEX1 = 40'h80_1000_0000;

  task automatic wait_frames(input int eye, input int count);
    while (frames_of(eye) < count) begin
      @(posedge clk);
    end
  endtask

  function automatic int fill_beats_of(input int unsigned pix[], input int first = 0);
    int count = 0;
    for (int i = first; i + 1 < pix.size(); i += 2) begin
      if (pix[i] == env.underrun_color && pix[i + 1] == env.underrun_color) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // two-eye scene: eye 0 static, eye 1 sliding along a wide texture

  localparam int SLIDE_FRAMES = 4;
  localparam int SLIDE_TEX_W = 448;
  localparam int SLIDE_PITCH = 4 * SLIDE_TEX_W;
  localparam bit [7:0] SLIDE_SID0 = 8'h10;
  localparam bit [7:0] SLIDE_SID1 = 8'h11;

  hmat_t       slide_pose[$];
  int unsigned slide_reads[2][$];
  int unsigned slide_last_reads[2];

  function automatic void slide_setup(input real left_scale);
    hmat_t h;
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, TEX1, SLIDE_PITCH, SLIDE_TEX_W, 96, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(SLIDE_SID0), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(SLIDE_SID1), .prot(NONSECURE), .out_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(96), .h(96));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(SLIDE_PITCH),
               .w(SLIDE_TEX_W), .h(96));
    make_homography(h, 5.0, left_scale, 32.0, 32.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h));
    for (int p = 0; p <= SLIDE_FRAMES; p++) begin
      make_homography(h, -5.0, 1.0, 32.0, 32.0, 48.0 + 64.0 * p, 48.0);
      slide_pose.push_back(h);
    end
    pose_write(.eye(RIGHT), .h(slide_pose[0]));
    eye_sid[0] = SLIDE_SID0;
    eye_sid[1] = SLIDE_SID1;
    slide_last_reads[0] = mem.reads_of_user[SLIDE_SID0];
    slide_last_reads[1] = mem.reads_of_user[SLIDE_SID1];
  endfunction

  // Once slice 0 of frame f has started, move eye 1 by 64 texels, so slices
  // 1 to 3 of frame f and slice 0 of frame f + 1 read lines never fetched.
  task automatic slide_frame(input int f);
    int starts;
    while (slice_frame[1] < f) begin
      @(posedge clk);
    end
    @(negedge clk);
    starts = slice_count[1];
    if (slice_frame[1] != f || slice_last_y[1] != 0) begin
      env.check_fail($sformatf("eye 1 was at slice %0d of frame %0d when its pose for frame %0d was due",
                               slice_last_y[1], slice_frame[1], f));
    end
    pose_write(.eye(RIGHT), .h(slide_pose[f + 1]));
    apb_flush();
    if (slice_count[1] != starts) begin
      env.check_fail($sformatf("eye 1 started slice %0d of frame %0d before its pose commit completed",
                               slice_last_y[1], slice_frame[1]));
    end
    wait_frames(0, f + 1);
    wait_frames(1, f + 1);
    for (int e = 0; e < 2; e++) begin
      slide_reads[e].push_back(mem.reads_of_user[eye_sid[e]] - slide_last_reads[e]);
      slide_last_reads[e] = mem.reads_of_user[eye_sid[e]];
    end
    note($sformatf("frame %0d done, %0d reads of eye 0, %0d of eye 1", f, slide_reads[0][f],
                   slide_reads[1][f]));
  endtask

  // Compare held frame f of an eye over rows row_lo to row_hi - 1.
  function automatic void check_held(input int eye, input int f, input int unsigned exp_pix[],
                                     input bit exp_prot[], input int row_lo, input int row_hi,
                                     input bit fill_allowed);
    int unsigned seen[];
    bit got = (eye == 0) ? sink0.get_frame(f, seen) : sink1.get_frame(f, seen);
    if (!got) begin
      env.check_fail($sformatf("eye %0d frame %0d is not held by the sink", eye, f));
      return;
    end
    void'(env.compare_frame(eye, f, seen, exp_pix, exp_prot, TOL, row_lo, row_hi, 1'b0,
                            fill_allowed));
  endfunction

  // Slice 0 of frame f took pose f of eye 1 and the other slices pose f + 1.
  function automatic void slide_check(input int f, input bit fill_allowed);
    ref_eye_t cfg;
    int unsigned exp_pix[];
    bit exp_prot[];
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    check_held(0, f, exp_pix, exp_prot, 0, 64, fill_allowed);
    cfg = env.active_cfg[1];
    cfg.layer[0].h = slide_pose[f];
    env.render(1, cfg, exp_pix, exp_prot);
    check_held(1, f, exp_pix, exp_prot, 0, SLICE_LINES, fill_allowed);
    cfg.layer[0].h = slide_pose[f + 1];
    env.render(1, cfg, exp_pix, exp_prot);
    check_held(1, f, exp_pix, exp_prot, SLICE_LINES, 64, fill_allowed);
  endfunction

  function automatic string fills_by_line(input int unsigned pix[], input int width);
    string text = "";
    for (int y = 0; y < pix.size() / width; y++) begin
      int count = 0;
      for (int x = 0; x < width; x += 2) begin
        if (pix[y * width + x] == env.underrun_color && pix[y * width + x + 1] == env.underrun_color) begin
          count++;
        end
      end
      text = {text, $sformatf(" %0d", count)};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // first-pixel latency, static eye 0 beside an eye 1 that misses

  task automatic test_latency();
    int worst = -1;
    int worst_other = -1;
    int measured = 0;
    watchdog_cycles = 400_000;

    slide_setup(1.0);
    probe_on = 1'b1;
    run_frames(0);
    for (int f = 0; f < SLIDE_FRAMES; f++) begin
      slide_frame(f);
      slide_check(f, f == 0);
    end
    probe_on = 1'b0;

    // check that eye 1 kept missing
    for (int f = 1; f < SLIDE_FRAMES; f++) begin
      if (2 * slide_reads[1][f] < slide_reads[1][0]) begin
        env.check_fail($sformatf("eye 1 read %0d bursts in frame %0d against %0d cold, so its lines did not miss",
                                 slide_reads[1][f], f, slide_reads[1][0]));
      end
    end

    // take the worst case over slices of the second and later frames
    foreach (slice_results[i]) begin
      if (slice_results[i].frame >= 1 && slice_results[i].frame < SLIDE_FRAMES) begin
        if (slice_results[i].eye == 0) begin
          measured++;
          if (slice_results[i].cycles > worst) begin
            worst = slice_results[i].cycles;
          end
        end else if (slice_results[i].cycles > worst_other) begin
          worst_other = slice_results[i].cycles;
        end
      end
    end
    env.checks_done++;
    if (measured != (SLIDE_FRAMES - 1) * 64 / SLICE_LINES) begin
      env.check_fail($sformatf("%0d slices of eye 0 measured, expected %0d", measured,
                               (SLIDE_FRAMES - 1) * 64 / SLICE_LINES));
    end
    note($sformatf("eye 1 (missing lines) worst %0d cycles", worst_other));
    $display("first-pixel latency worst %0d cycles (target %0d)", worst, LATENCY_TARGET);
    if (worst > LATENCY_TARGET) begin
      env.check_fail($sformatf("first-pixel latency %0d cycles exceeds the target of %0d", worst,
                               LATENCY_TARGET));
    end
  endtask

  // ---------------------------------------------------------------------------
  // first-pixel latency with a writeback job running at every slice start

  localparam longint unsigned LAT_WB_RING = 40'h88_0000_0000;
  localparam longint unsigned LAT_WB_DST = 40'h90_0000_0000;
  localparam bit [7:0] LAT_WB_SID = 8'h52;
  localparam int LAT_WB_CTX = 2;
  localparam int LAT_WB_JOBS = 31;

  task automatic test_latency_wb();
    int worst[2] = '{-1, -1};
    int measured = 0;
    int idle_slices = 0;
    int prev_bursts = -1;
    logic [31:0] status;
    logic [31:0] cons;
    watchdog_cycles = 600_000;

    // display scene of top_latency and a best-effort ring of eye 0 writebacks
    slide_setup(1.0);
    ctx_open(LAT_WB_CTX, .weight(1), .ways(8'b1100_0000), .sid(LAT_WB_SID), .prot(NONSECURE),
             .best_effort(1'b1), .out_cap(16), .mshr_cap(16));
    env.ring_setup(LAT_WB_CTX, LAT_WB_RING, 5);
    for (int j = 0; j < LAT_WB_JOBS; j++) begin
      job_submit(LAT_WB_CTX, .kind(WRITEBACK), .dst(LAT_WB_DST), .scale(FULL), .eye(LEFT),
                 .fmt(RGBA8), .tag(j), .doorbell(j == LAT_WB_JOBS - 1));
    end
    wb_watch_sid = int'(LAT_WB_SID);

    // run the frames of top_latency
    probe_on = 1'b1;
    run_frames(0);
    for (int f = 0; f < SLIDE_FRAMES; f++) begin
      slide_frame(f);
      slide_check(f, f == 0);
    end
    probe_on = 1'b0;

    // worst latency of each eye over the warm frames, and writeback progress between slice starts
    foreach (slice_results[i]) begin
      if (slice_results[i].frame < 1 || slice_results[i].frame >= SLIDE_FRAMES) begin
        continue;
      end
      if (slice_results[i].cycles > worst[slice_results[i].eye]) begin
        worst[slice_results[i].eye] = slice_results[i].cycles;
      end
      if (slice_results[i].eye == 0) begin
        measured++;
        if (prev_bursts >= 0 && int'(slice_results[i].wb_bursts) <= prev_bursts) begin
          idle_slices++;
          note($sformatf("no writeback read or write between the slice starts before frame %0d y %0d",
                         slice_results[i].frame, slice_results[i].y));
        end
        prev_bursts = int'(slice_results[i].wb_bursts);
      end
    end
    env.checks_done++;
    if (measured != (SLIDE_FRAMES - 1) * 64 / SLICE_LINES) begin
      env.check_fail($sformatf("%0d slices of eye 0 measured, expected %0d", measured,
                               (SLIDE_FRAMES - 1) * 64 / SLICE_LINES));
    end
    if (idle_slices != 0) begin
      env.check_fail($sformatf("writeback made no progress across %0d slice starts", idle_slices));
    end

    // the ring still holds work, so a job ran across every slice start
    reg_read(env.caddr(LAT_WB_CTX, C_STATUS), status);
    reg_read(env.caddr(LAT_WB_CTX, C_RING_CONS), cons);
    note($sformatf("writeback ctx %0d: C_STATUS 0x%0h, %0d of %0d jobs done, %0d write bursts",
                   LAT_WB_CTX, status, cons[15:0], LAT_WB_JOBS, mem.writes_of_user[LAT_WB_SID]));
    if (status[1] || !status[3] || int'(cons[15:0]) == 0 || int'(cons[15:0]) >= LAT_WB_JOBS) begin
      env.check_fail($sformatf("writeback ctx %0d was not busy throughout (C_STATUS 0x%0h, %0d jobs done)",
                               LAT_WB_CTX, status, cons[15:0]));
    end
    env.check_writeback(LEFT, LAT_WB_DST, 256, RGBA8);

    $display("first-pixel latency with writeback, worst over every warm slice: eye 0 %0d cycles, eye 1 (missing lines) %0d cycles (target %0d)",
             worst[0], worst[1], LATENCY_TARGET);
    if (worst[0] > LATENCY_TARGET) begin
      env.check_fail($sformatf("first-pixel latency %0d cycles with writeback exceeds the target of %0d",
                               worst[0], LATENCY_TARGET));
    end
  endtask

  // ---------------------------------------------------------------------------
  // read bytes per output pixel on a full-width RGB10A2 layer

  task automatic test_bytes(input int angle);
    hmat_t h;
    int unsigned exp_pix[];
    bit exp_prot[];
    real per_pixel;
    real per_pixel_ar;
    longint unsigned pixels;
    longint unsigned first_bytes;
    localparam int WIDTH = 2160;
    localparam int HEIGHT = 48;
    localparam int TEX_SIZE = 2176;
    localparam int PITCH = 4 * TEX_SIZE;
    localparam int BAND_LO = 880;
    localparam int BAND_ROWS = 420;
    localparam int MEASURED_FRAMES = 3;
    watchdog_cycles = 1_500_000;

    // Fill only the band of texel rows that the rotated panel samples, to keep
    // the sparse memory small. Both the design and the model read zero
    // elsewhere.
    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.fill_texture(RGB10A2, TEX0 + longint'(BAND_LO) * PITCH, PITCH, TEX_SIZE, BAND_ROWS, 0);
    note("texture filled");
    ctx_open(0, .weight(1), .ways(8'hFF), .sid(8'h23), .prot(NONSECURE), .out_cap(128),
             .mshr_cap(128));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGB10A2), .base(TEX0), .pitch(PITCH),
               .w(TEX_SIZE), .h(TEX_SIZE), .border(32'hFF30_6090));

    // A magnification of 1.3 steps 1 / 1.3 texel per panel pixel.
    make_homography(h, real'(angle), 1.0 / 1.3, WIDTH / 2.0, HEIGHT / 2.0, TEX_SIZE / 2.0,
                    TEX_SIZE / 2.0);
    pose_write(.eye(LEFT), .h(h));

    // drain at the 120 Hz line time of a 2250-pixel raster
    sink_timing(173, 67, 3334);

    // count from the start, then over the frames after the first
    bytes_on = 1'b1;
    run_frames(1);
    first_bytes = r_bytes;
    r_bytes = 0;
    ar_bytes = 0;
    for (int f = 1; f <= MEASURED_FRAMES; f++) begin
      longint unsigned frame_start = r_bytes;
      run_frames(1);
      note($sformatf("frame %0d: %0d read bytes, %0.2f per output pixel", f, r_bytes - frame_start,
                     real'(r_bytes - frame_start) / real'(WIDTH * HEIGHT)));
    end
    bytes_on = 1'b0;
    pixels = longint'(MEASURED_FRAMES) * WIDTH * HEIGHT;
    per_pixel = real'(r_bytes) / real'(pixels);
    per_pixel_ar = real'(ar_bytes) / real'(pixels);
    note($sformatf("%0d read data bytes and %0d requested bytes over %0d output pixels", r_bytes,
                   ar_bytes, pixels));
    $display("read bytes per output pixel at %0d degrees: %0.2f", angle, per_pixel);

    // A 48-line frame leaves part of its texels cached for the next frame,
    // which a full-height frame would not, so the cold first frame is printed
    // beside the figure.
    note($sformatf("requested bytes per output pixel %0.2f, first frame %0.2f, texel area %0.2f",
                   per_pixel_ar, real'(first_bytes) / real'(WIDTH * HEIGHT), 4.0 / (1.3 * 1.3)));
    if (r_bytes == 0) begin
      env.check_fail("no read data counted");
    end

    // compare the last two frames with the model
    note("rendering the model frame");
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, frames_of(0) - 2, exp_pix, exp_prot, TOL));
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // read DECERR halts one of two contexts sharing an eye

  task automatic test_decerr();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned exp_pix[];
    bit exp_prot[];
    logic [31:0] data;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint unsigned fault_addr;
    int unsigned reads_after_halt;
    localparam bit [7:0] SID0 = 8'h40;
    localparam bit [7:0] SID1 = 8'h41;
    localparam int unsigned FILL1 = 32'hFF20_80C0;
    localparam int TEX1_PITCH = 256;
    localparam int TEX1_SIZE = 48;
    watchdog_cycles = 400_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(100, 0, 200));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, TEX1, TEX1_PITCH, TEX1_SIZE, TEX1_SIZE, 1);
    slr_tb_mem_pkg::add_err_range(TEX1, TEX1 + longint'(TEX1_PITCH) * (TEX1_SIZE + 1) - 1,
                                  AXI_RESP_DECERR);
    ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(SID1), .prot(NONSECURE), .fill(FILL1));
    env.reg_write(env.caddr(0, C_IRQ_ENABLE), 32'h7);
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h7);

    // place a full-panel layer of ctx 0 under a partial layer of ctx 1
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(TEX1_PITCH),
               .w(TEX1_SIZE), .h(TEX1_SIZE), .border(32'h4020_1008));
    make_homography(h, 4.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -6.0, 0.9, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(12), .y0(8), .x1(52), .y1(56));

    // run the first frame, which takes the fault
    run_frames(1, .hz(120));

    // Clear the underrun record of the cold first frame in vertical blanking,
    // where no underrun can occur, and count from there.
    env.reg_write(env.gaddr(G_UNDERRUN_CNT0), 32'h0);
    env.reg_write(env.gaddr(G_IRQ_STATUS), 32'h3);
    apb_flush();
    underruns_before_reset[0] = sink0.underrun_beats;
    underruns_before_reset[1] = sink1.underrun_beats;
    note($sformatf("underrun beats of the cold first frame: %0d", underruns_before_reset[0]));

    // check the fault record of ctx 1
    note("fault record");
    apb.post_read_check(env.caddr(1, C_STATUS), 32'h3, 32'hF, APB_PRIV_SECURE, "ctx 1 C_STATUS");
    apb.post_read_check(env.caddr(1, C_FAULT_CODE), 32'(FAULT_RD_DECERR), 32'hF, APB_PRIV_SECURE,
                        "ctx 1 C_FAULT_CODE");
    apb.post_read_check(env.caddr(1, C_IRQ_STATUS), 32'h2, 32'h7, APB_PRIV_SECURE,
                        "ctx 1 C_IRQ_STATUS");
    apb.post_read_check(env.caddr(0, C_STATUS), 32'h1, 32'hF, APB_PRIV_SECURE, "ctx 0 C_STATUS");
    apb.post_read_check(env.caddr(0, C_FAULT_CODE), 32'h0, 32'hF, APB_PRIV_SECURE,
                        "ctx 0 C_FAULT_CODE");
    apb.post_read_check(env.caddr(0, C_IRQ_STATUS), 32'h0, 32'h7, APB_PRIV_SECURE,
                        "ctx 0 C_IRQ_STATUS");
    reg_read(env.caddr(1, C_FAULT_ADDR_LO), addr_lo);
    reg_read(env.caddr(1, C_FAULT_ADDR_HI), addr_hi);
    fault_addr = {addr_hi[7:0], addr_lo};
    env.checks_done++;
    note($sformatf("ctx 1 fault address 0x%010h", fault_addr));
    if (fault_addr < TEX1 || fault_addr >= TEX1 + longint'(TEX1_PITCH) * (TEX1_SIZE + 1)) begin
      env.check_fail($sformatf("ctx 1 fault address 0x%010h is outside its surface", fault_addr));
    end
    if (ctx_irq !== 8'b0000_0010) begin
      env.check_fail($sformatf("o_ctx_irq is %08b, expected only ctx 1", ctx_irq));
    end

    // run three more frames with ctx 1 halted
    reads_after_halt = mem.reads_of_user[SID1];
    run_frames(3, .hz(120));
    env.checks_done++;
    if (mem.reads_of_user[SID1] != reads_after_halt) begin
      env.check_fail($sformatf("halted ctx 1 issued %0d reads", mem.reads_of_user[SID1] -
                               reads_after_halt));
    end
    note($sformatf("reads of ctx 0 %0d, of ctx 1 %0d in all", mem.reads_of_user[SID0],
                   mem.reads_of_user[SID1]));

    // check that every held frame shows ctx 1 in its fill colour
    cfg = env.active_cfg[0];
    cfg.ctx_halted[1] = 1'b1;
    env.render(0, cfg, exp_pix, exp_prot);
    for (int f = 0; f < 4; f++) begin
      void'(compare_frame(0, f, exp_pix, exp_prot, TOL));
    end

    // check for underruns since the first frame
    reg_read(env.gaddr(G_UNDERRUN_CNT0), data);
    env.checks_done++;
    if (data != 0 || sink0.underrun_beats != underruns_before_reset[0]) begin
      env.check_fail($sformatf("UNDERRUN_CNT0 %0d and %0d fill beats after the first frame", data,
                               sink0.underrun_beats - underruns_before_reset[0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // sinks faster than the engine

  task automatic test_underrun();
    logic [31:0] irq_status;
    logic [31:0] count;
    int resumed = 0;
    localparam int FRAMES = 3;
    watchdog_cycles = 300_000;

    // The sinks take a beat every other cycle with 8 cycles of blanking, and
    // the scheduler keeps only two lines of lead, so the misses of eye 1 open
    // gaps in both outputs. Eye 0 samples a 32 x 32 texel area that stays
    // cached, so its output can resume between gaps. Vertical blanking is long
    // so the counters are read while no underrun can occur.
    slide_setup(0.5);
    env.reg_write(env.gaddr(G_LEAD_TARGET), 32'd2);
    sink_timing(128, 8, 2000);
    probe_on = 1'b1;
    run_frames(0);
    for (int f = 0; f < FRAMES; f++) begin
      slide_frame(f);
    end

    // check that counters, interrupt bits and fill beats agree
    reg_read(env.gaddr(G_IRQ_STATUS), irq_status);
    for (int e = 0; e < 2; e++) begin
      int fill_total = 0;
      int sink_beats = (e == 0) ? sink0.underrun_beats : sink1.underrun_beats;
      reg_read(env.gaddr(e == 0 ? G_UNDERRUN_CNT0 : G_UNDERRUN_CNT1), count);
      for (int f = 0; f < FRAMES; f++) begin
        int unsigned seen[];
        int fills;
        bit got = (e == 0) ? sink0.get_frame(f, seen) : sink1.get_frame(f, seen);
        if (!got || seen.size() != 64 * 64) begin
          env.check_fail($sformatf("eye %0d frame %0d not held with 4096 pixels", e, f));
          continue;
        end
        fills = fill_beats_of(seen);
        fill_total += fills;
        resumed += 32 * 63 - fill_beats_of(seen, 64);
        note($sformatf("eye %0d frame %0d: %0d of 2048 beats filled, by line %s", e, f, fills,
                       fills_by_line(seen, 64)));
        if (seen[0] == env.underrun_color && seen[1] == env.underrun_color) begin
          env.check_fail($sformatf("eye %0d frame %0d starts with a fill beat", e, f));
        end
      end
      note($sformatf("output %0d: UNDERRUN_CNT %0d, sink counted %0d, %0d fill beats in the frames",
                     e, count, sink_beats, fill_total));
      env.checks_done++;
      if (fill_total == 0) begin
        env.check_fail($sformatf("output %0d never underran, so the fill path was not exercised", e));
      end
      if (count != fill_total || sink_beats != fill_total) begin
        env.check_fail($sformatf("output %0d: UNDERRUN_CNT %0d, sink %0d, fill beats %0d", e, count,
                                 sink_beats, fill_total));
      end
      if (!irq_status[e]) begin
        env.check_fail($sformatf("IRQ_STATUS.UNDERRUN%0d is clear after underruns", e));
      end
    end

    // check that some lines below line 0 carry pixels again
    note($sformatf("%0d beats sent from the engine below line 0", resumed));
    if (resumed == 0) begin
      env.check_fail("no output resumed below line 0, so dropping late pixels was not exercised");
    end

    // compare the beats that were not filled with the model
    for (int f = 0; f < FRAMES; f++) begin
      slide_check(f, 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // test selection

  // ---------------------------------------------------------------------------
  // target runs

  `include "perf_targets.svh"
  `include "tests_load.svh"

  initial begin
    env = new(apb.queue);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST given");
      $fatal(1, "no test");
    end
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    note($sformatf("test %s", test_name));

    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "top_latency": test_latency();
      "top_latency_wb": test_latency_wb();
      "top_bytes_0deg": test_bytes(0);
      "top_bytes_10deg": test_bytes(10);
      "top_decerr": test_decerr();
      "top_underrun": test_underrun();
      default: begin
        bit found;
        found = 1'b0;
        run_target_test(test_name, found);
        if (!found) run_load_test(test_name, found);
        if (!found) begin
          $display("TEST FAILED: unknown test %s", test_name);
          $fatal(1, "unknown test");
        end
      end
    endcase
    finish_test();
  end

endmodule
