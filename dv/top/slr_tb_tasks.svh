// Module-level tasks of tb_top

// ---------------------------------------------------------------------------
// driver calls with the sinks and the APB BFM

function automatic void note(string msg);
  env.note(msg);
endfunction

function automatic void panel_setup(input int width, input int height, input bit sbs = 1'b0);
  env.panel_setup(width, height, sbs);
  sink0.width = width;
  sink0.height = height;
  sink1.width = width;
  sink1.height = height;
  sink0.underrun_color = env.underrun_color;
  sink1.underrun_color = env.underrun_color;
endfunction

function automatic void engine_start(input bit [1:0] eyes);
  env.engine_start(eyes);
  first_frame[0] = frames_of(0);
  first_frame[1] = frames_of(1);
  if (eyes[0] || env.layout_sbs) begin
    sink0.start();
  end
  if (eyes[1] || env.layout_sbs) begin
    sink1.start();
  end
endfunction

function automatic void ctx_open(input int ctx, input int weight = 1, input bit [7:0] ways = 8'hFF,
                                 input int rd_bytes_per_us = 0, input bit [7:0] sid = 8'h00,
                                 input bit [2:0] prot = NONSECURE, input bit best_effort = 1'b0,
                                 input int depth = 4096, input int out_cap = CAP_RESET_OUT,
                                 input int mshr_cap = CAP_RESET_MSHR,
                                 input int unsigned fill = 32'hFF00_0000,
                                 input int watchdog_us = 0, input bit write_limits = 1'b1);
  env.ctx_open(ctx, weight, ways, rd_bytes_per_us, sid, prot, best_effort, depth, out_cap,
               mshr_cap, fill, watchdog_us, write_limits);
endfunction

function automatic void layer_bind(input int ctx, input eye_e eye, input int layer,
                                   input tex_fmt_e fmt = RGBA8, input longint unsigned base = 0,
                                   input int pitch = 0, input int w = 0, input int h = 0,
                                   input longint unsigned mesh = 0, input warp_e warp = WARP_AUTO,
                                   input longint unsigned chroma = 0,
                                   input int unsigned border = 0, input bit protect = 1'b0,
                                   input bit enable = 1'b1, input bit commit = 1'b1,
                                   input logic [2:0] apb_prot = APB_PRIV_SECURE,
                                   input bit expect_err = 1'b0);
  env.layer_bind(ctx, eye, layer, fmt, base, pitch, w, h, mesh, warp, chroma, border, protect,
                 enable, commit, apb_prot, expect_err);
endfunction

// The commit applies from the next 16-line slice, never inside one.
function automatic void pose_write(input eye_e eye, input hmat_t h, input int layer = 0,
                                   input int x0 = 0, input int y0 = 0, input int x1 = -1,
                                   input int y1 = -1, input bit commit = 1'b1);
  env.pose_write(eye, h, layer, x0, y0, x1, y1, commit);
endfunction

function automatic void job_submit(input int ctx, input int kind = WRITEBACK,
                                   input longint unsigned dst = 0, input scale_e scale = FULL,
                                   input eye_e eye = LEFT, input tex_fmt_e fmt = RGBA8,
                                   input int pitch = 0, input int tag = 0,
                                   input bit doorbell = 1'b1);
  env.job_submit(ctx, kind, dst, scale, eye, fmt, pitch, tag, doorbell);
endfunction

// Compare a captured frame, the last one by default, with an expected frame.
// Underrun fill is allowed only in the first frame after the engine starts,
// while the cache and line FIFO are cold.
function automatic int compare_frame(input int eye, input int frame, input int unsigned exp_pix[],
                                     input bit exp_prot[], input int tol_lsb,
                                     input int row_lo = 0, input int row_hi = -1,
                                     input bit quiet = 1'b0, input string fill_tag = "");
  int unsigned seen[];
  int index = (frame < 0) ? frames_of(eye) - 1 : frame;
  bit got = (eye == 0) ? sink0.get_frame(index, seen) : sink1.get_frame(index, seen);
  if (!got) begin
    if (!quiet) begin
      env.check_fail($sformatf("eye %0d frame %0d is not held by the sink", eye, index));
    end
    return -1;
  end
  return env.compare_frame(eye, index, seen, exp_pix, exp_prot, tol_lsb, row_lo, row_hi, quiet,
                           index == first_frame[eye], fill_tag);
endfunction

task automatic apb_flush();
  apb.flush();
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                        input logic [2:0] prot = APB_PRIV_SECURE, input bit expect_err = 1'b0);
  apb.read(addr, data, prot, expect_err);
endtask

// Program the sinks with the pixel rate of a 2250 x 2250 total raster at the
// given refresh rate. Horizontal blanking is twice the active time, so a
// small test panel keeps a lead of several hundred cycles per line against
// memory latency, and vertical blanking is two lines.
task automatic sink_timing_hz(input int hz);
  real beat_rate = (2250.0 * 2250.0 * hz / 2.0) / CLOCK_HZ;
  int  rate = int'(beat_rate * 256.0);
  int  active = int'((env.shadow_cfg[0].width / 2) / beat_rate) + 1;
  int  hblank = (2 * active < 64) ? 64 : 2 * active;
  sink_timing(rate, hblank, 2 * (active + hblank));
endtask

task automatic sink_timing(input int rate, input int hblank, input int vblank);
  sink0.configure(env.shadow_cfg[0].width, env.shadow_cfg[0].height, rate, hblank, vblank);
  sink1.configure(env.shadow_cfg[1].width, env.shadow_cfg[1].height, rate, hblank, vblank);
  sink_configured = 1'b1;
  note($sformatf("sink timing: %0d beats per 256 cycles, hblank %0d, vblank %0d", rate, hblank,
                 vblank));
endtask

function automatic int frames_of(int eye);
  return eye == 0 ? sink0.frames_done : sink1.frames_done;
endfunction

function automatic int underrun_beats_of(int eye);
  return int'(eye == 0 ? sink0.underrun_beats : sink1.underrun_beats);
endfunction

// Run until every enabled output has sent n more frames.
task automatic run_frames(input int n, input int hz = 120);
  int start[2];
  bit done;
  if (!sink_configured) begin
    sink_timing_hz(hz);
  end
  if (!env.engine_on) begin
    engine_start(env.bound_eyes());
  end
  apb_flush();
  start[0] = frames_of(0);
  start[1] = frames_of(1);
  note($sformatf("run_frames %0d", n));
  do begin
    @(posedge clk);
    done = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if ((env.eyes_on[e] || env.layout_sbs) && frames_of(e) < start[e] + n) begin
        done = 1'b0;
      end
    end
  end while (!done);
  note($sformatf("run_frames done, frames %0d and %0d", frames_of(0), frames_of(1)));
endtask

task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

task automatic check_frame(input eye_e eye, input int tol_lsb = 1, input int frame = -1,
                           input string fill_tag = "");
  int unsigned exp_pix[];
  bit exp_prot[];
  int index = (frame < 0) ? frames_of(eye) - 1 : frame;
  void'(env.render_frame(eye, index, env.active_cfg[eye], exp_pix, exp_prot));
  void'(compare_frame(.eye(eye), .frame(index), .exp_pix(exp_pix), .exp_prot(exp_prot),
                      .tol_lsb(tol_lsb), .fill_tag(fill_tag)));
endtask

task automatic final_checks();
  logic [31:0] data;
  logic [31:0] irq_status;
  int seen_lo;
  int seen_hi;

  // frame counter against the sinks
  for (int e = 0; e < 2; e++) begin
    if (env.eyes_on[e] || env.layout_sbs) begin
      int count;
      seen_lo = frames_of(e) - frames_before_reset[e];
      reg_read(env.gaddr(G_FRAME_COUNT), data);
      seen_hi = frames_of(e) - frames_before_reset[e];
      count = (e == 0) ? int'(data[15:0]) : int'(data[31:16]);
      if (count < (seen_lo & 16'hFFFF) || count > (seen_hi & 16'hFFFF)) begin
        env.sb_fail($sformatf("FRAME_COUNT of output %0d reads %0d, the sink saw %0d to %0d", e,
                          count, seen_lo, seen_hi));
      end
    end
  end

  // underruns: the counter, the interrupt bit and the fill beats seen agree
  for (int e = 0; e < 2; e++) begin
    int before_status;
    int before_count;
    int after_count;
    before_status = underrun_beats_of(e) - underruns_before_reset[e];
    reg_read(env.gaddr(G_IRQ_STATUS), irq_status);
    before_count = underrun_beats_of(e) - underruns_before_reset[e];
    reg_read(env.gaddr(e == 0 ? G_UNDERRUN_CNT0 : G_UNDERRUN_CNT1), data);

    // Take the sink's count one edge after the read as well. A fill beat sent in the cycle
    // that the read samples is counted by the sink at the next edge, so while underruns go
    // on the register lies between the two counts. A run that ends quietly has them equal.
    @(posedge clk);
    after_count = underrun_beats_of(e) - underruns_before_reset[e];
    note($sformatf("output %0d: UNDERRUN_CNT %0d, %0d to %0d beats of the underrun colour", e,
                   data, before_count, after_count));
    if (int'(data) < before_count || int'(data) > after_count) begin
      env.check_fail($sformatf("output %0d: UNDERRUN_CNT %0d, but %0d to %0d fill beats sent", e,
                               data, before_count, after_count));
    end
    if (irq_status[e] ? (data == 0) : (before_status != 0)) begin
      env.check_fail($sformatf("output %0d: IRQ_STATUS.UNDERRUN %b with UNDERRUN_CNT %0d", e,
                               irq_status[e], data));
    end
  end
endtask

task automatic finish_test();
  int unsigned total;

  apb_flush();
  if (env.engine_on) begin
    final_checks();
  end
  note($sformatf("reads %0d (max outstanding per ctx %0d %0d %0d %0d), writes %0d, read bytes %0d",
                 env.reads_seen, env.ctx_max_outstanding[0], env.ctx_max_outstanding[1],
                 env.ctx_max_outstanding[2], env.ctx_max_outstanding[3], env.writes_seen, mem.bytes_read));
  note($sformatf("bytes written %0d", mem.bytes_written));
  env.release_summary();
  note($sformatf("frames %0d and %0d, protected pixels checked %0d, reordered bursts %0d",
                 frames_of(0), frames_of(1), env.protected_checked, mem.reordered));
  if (env.checks_done == 0) begin
    env.check_fail("the test compared nothing");
  end
  total = apb.errors + mem.errors + sink0.errors + sink1.errors + env.sb_errors + env.check_errors +
          port_errors;
  $display("errors: apb %0d, memory %0d, sinks %0d %0d, scoreboards %0d, checks %0d, ports %0d",
           apb.errors, mem.errors, sink0.errors, sink1.errors, env.sb_errors, env.check_errors,
           port_errors);
  if (total == 0 && env.target_misses.size() == 0) begin
    $display("TEST PASSED %s", test_name);
    $finish;
  end else if (total == 0) begin
    $display("TEST MISSED %s: %s", test_name, slr_tb_miss_pkg::tag_list(env.target_misses));
    $finish;
  end else begin
    $display("TEST FAILED %s with %0d errors", test_name, total);
    $fatal(1, "test failed");
  end
endtask
