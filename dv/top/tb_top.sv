// Sylvite-LSR top-level testbench

module tb_top;
  `include "slr_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // resets

  task automatic block_reset(input int cycles = 8, input bit with_memory = 1'b1);
    apb_flush();
    note("block reset");
    rst_n <= 1'b0;
    if (with_memory) begin
      mem_rst_n <= 1'b0;
    end
    repeat (cycles) @(posedge clk);

    // Take the sinks' counts inside the reset, where they stand still. Taken
    // before it, a beat counted at the same edge could fall on either side.
    frames_before_reset[0] = frames_of(0);
    frames_before_reset[1] = frames_of(1);
    underruns_before_reset[0] = sink0.underrun_beats;
    underruns_before_reset[1] = sink1.underrun_beats;

    // forget the releases of the frames that the reset cut off
    env.release_prune(0, frames_of(0), int'(32'h7fff_ffff));
    env.release_prune(1, frames_of(1), int'(32'h7fff_ffff));
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    env.mirror_reset();
    env.scoreboard_reset();

    // Return before the edge that samples reset high, so a request queued
    // now starts its setup phase in the first cycle after reset.
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // common setups

  localparam longint unsigned TEX0 = 40'h80_0000_0000;
  localparam longint unsigned TEX1 = 40'h80_1000_0000;
  localparam longint unsigned TEX2 = 40'h80_2000_0000;
  localparam longint unsigned TEX3 = 40'h80_3000_0000;
  localparam longint unsigned WB_DST = 40'h90_0000_0000;

  task automatic single_layer_setup(input int width, input int height, input real angle,
                                    input real scale, input tex_fmt_e fmt = RGBA8,
                                    input int style = 0, input bit fill = 1'b1,
                                    input bit [7:0] sid = 8'h23,
                                    input bit [2:0] prot = NONSECURE, input int out_cap = 24);
    hmat_t h;
    int tex_w = width + width / 4;
    int tex_h = height + height / 2;
    int pitch = ((4 * tex_w + 63) / 64) * 64;
    panel_setup(width, height);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    if (fill) begin
      env.fill_texture(fmt, TEX0, pitch, tex_w, tex_h, style);
    end
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .rd_bytes_per_us(4000), .sid(sid),
             .prot(prot), .depth(4096), .out_cap(out_cap));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(fmt), .base(TEX0), .pitch(pitch), .w(tex_w),
               .h(tex_h), .border(32'hFF30_6090));
    make_homography(h, angle, scale, width / 2.0, height / 2.0, tex_w / 2.0, tex_h / 2.0);
    pose_write(.eye(LEFT), .h(h));
  endtask

  // ---------------------------------------------------------------------------
  // tests

  task automatic test_e2e_rgba8();
    watchdog_cycles = 200_000;
    single_layer_setup(128, 64, 7.0, 1.1);
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 2));
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(frames_of(0) - 1));
    if (env.reads_seen == 0 || mem.reordered == 0) begin
      env.check_fail($sformatf("%0d reads and %0d reordered bursts, so reordering was not exercised",
                               env.reads_seen, mem.reordered));
    end
  endtask

  task automatic two_eye_setup(input bit sbs);
    hmat_t h;
    panel_setup(64, 64, sbs);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, TEX1, 384, 96, 96, 2);
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .sid(8'h10), .prot(NONSECURE));
    ctx_open(1, .weight(1), .ways(8'b1111_0000), .sid(8'h11), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(96), .h(96));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(384), .w(96),
               .h(96));
    make_homography(h, -5.0, 1.2, 32.0, 32.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, 5.0, 0.9, 32.0, 32.0, 44.0, 50.0);
    pose_write(.eye(RIGHT), .h(h));
  endtask

  task automatic test_two_panels();
    watchdog_cycles = 200_000;
    two_eye_setup(1'b0);
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));
  endtask

  task automatic test_sbs();
    watchdog_cycles = 200_000;
    two_eye_setup(1'b1);
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    check_frame(.eye(RIGHT), .tol_lsb(TOL));
  endtask

  task automatic test_rgb10a2();
    hmat_t h;
    watchdog_cycles = 200_000;
    // Two layers at 150 to 400 cycles of latency need more than 24 reads in
    // flight, or the context's own cap starves the display.
    single_layer_setup(64, 64, 10.0, 0.8, RGB10A2, 2, .out_cap(64));
    env.fill_texture(RGB10A2, TEX1, 384, 80, 80, 1);
    layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGB10A2), .base(TEX1), .pitch(384), .w(80),
               .h(80), .border(32'h8040_2010));
    make_homography(h, -3.0, 1.3, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(6), .y0(10), .x1(58), .y1(50));
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  task automatic test_layers();
    hmat_t h;
    watchdog_cycles = 200_000;
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(100, 0, 200));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, TEX1, 256, 48, 48, 1);
    env.fill_texture(RGB10A2, TEX2, 256, 40, 40, 1);
    env.fill_texture(RGBA8, TEX3, 128, 24, 24, 1);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h30), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h31), .prot(NONSECURE));
    ctx_open(2, .ways(8'b1111_0000), .sid(8'h32), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .border(32'h4020_1008));
    layer_bind(2, .eye(LEFT), .layer(2), .fmt(RGB10A2), .base(TEX2), .pitch(256), .w(40),
               .h(40), .border(32'h0000_0000));
    layer_bind(1, .eye(LEFT), .layer(3), .fmt(RGBA8), .base(TEX3), .pitch(128), .w(24), .h(24),
               .border(32'h80FF_8000));
    make_homography(h, 4.0, 1.1, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -8.0, 1.0, 24.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(8), .y0(16), .x1(40), .y1(48));
    make_homography(h, 15.0, 0.9, 45.0, 17.0, 20.0, 20.0);
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(30), .y0(4), .x1(60), .y1(30));
    // a rectangle with odd edges and a pose that samples past the texture
    make_homography(h, 0.0, 1.5, 32.0, 48.0, 12.0, 12.0);
    pose_write(.eye(LEFT), .h(h), .layer(3), .x0(13), .y0(33), .x1(51), .y1(63));
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  task automatic test_offpanel();
    hmat_t h;
    watchdog_cycles = 200_000;
    single_layer_setup(64, 64, 2.0, 1.0);
    env.fill_texture(RGBA8, TEX1, 256, 64, 64, 0);
    env.fill_texture(RGBA8, TEX2, 256, 64, 64, 0);
    env.fill_texture(RGBA8, TEX3, 256, 64, 64, 0);
    make_homography(h, 0.0, 1.0, 32.0, 32.0, 32.0, 32.0);
    layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(64), .h(64));
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(80), .y0(8), .x1(120), .y1(40));
    layer_bind(0, .eye(LEFT), .layer(2), .fmt(RGBA8), .base(TEX2), .pitch(256), .w(64), .h(64));
    pose_write(.eye(LEFT), .h(h), .layer(2), .x0(0), .y0(100), .x1(64), .y1(120));
    layer_bind(0, .eye(LEFT), .layer(3), .fmt(RGBA8), .base(TEX3), .pitch(256), .w(64), .h(64));
    pose_write(.eye(LEFT), .h(h), .layer(3), .x0(20), .y0(10), .x1(20), .y1(40));
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    // report memory traffic of layers that cover nothing
    foreach (env.rd_ranges[i]) begin
      note($sformatf("%s: %0d reads", env.rd_ranges[i].what, env.rd_ranges[i].reads));
    end
  endtask

  // W falls through the threshold across the panel, so the left part is
  // border and the right part samples the texture through a strong perspective.
  task automatic test_w_border();
    hmat_t h;
    real g = 0.0015;
    real p0 = 24.0;
    watchdog_cycles = 200_000;
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h40), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80),
               .border(32'hFF20_80C0));
    env.w_threshold(round_fixed(0.01, 24));
    h[0] = round_fixed(40.0 * g, 24);
    h[1] = 0;
    h[2] = round_fixed(-40.0 * g * p0 + 0.05, 16);
    h[3] = round_fixed(30.0 * g, 24);
    h[4] = round_fixed(0.0005, 24);
    h[5] = round_fixed(-30.0 * g * p0, 16);
    h[6] = round_fixed(g, 40);
    h[7] = round_fixed(0.0003, 40);
    h[8] = round_fixed(-g * p0 - 0.0003 * 32.0, 24);
    pose_write(.eye(LEFT), .h(h));
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    // the model must see both border and sampled pixels, or the case is void
    begin
      int unsigned pix[];
      bit prot[];
      int border_count = 0;
      env.render(0, env.active_cfg[0], pix, prot);
      foreach (pix[i]) begin
        if (pix[i] == pix_word(771, 514, 128)) begin
          border_count++;
        end
      end
      note($sformatf("%0d of %0d pixels show the border colour", border_count, pix.size()));
      if (border_count == 0 || border_count == pix.size()) begin
        env.check_fail("the pose does not split the panel into border and sampled pixels");
      end
    end
  endtask

  task automatic test_protected();
    hmat_t h;
    logic [31:0] data;
    watchdog_cycles = 300_000;
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(0, 0, 0));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 2);
    env.fill_texture(RGBA8, TEX1, 256, 48, 48, 3);
    ctx_open(2, .ways(8'b0000_1111), .sid(8'h62), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h51), .prot(SECURE));
    layer_bind(2, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    make_homography(h, 3.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));

    // access checks around protection
    note("access checks");
    layer_bind(2, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80),
               .protect(1'b1), .commit(1'b0), .expect_err(1'b1));
    reg_read(env.caddr(1, C_STREAM), data, APB_PRIV_NONSECURE, 1'b1);
    env.reg_write(env.caddr(1, C_FILL), 32'h1234_5678, APB_PRIV_NONSECURE, 1'b1);
    env.reg_write(env.gaddr(G_DISP_SECURE), 32'h1, APB_PRIV_NONSECURE, 1'b1);
    apb.post_read_check(env.gaddr(G_DISP_SECURE), 32'h0, 32'h1, APB_PRIV_SECURE, "DISP_SECURE");
    apb.post_read_check(env.caddr(1, C_STREAM), {21'h0, SECURE, 8'h51}, 32'h7FF, APB_PRIV_SECURE,
                        "C_STREAM");

    // protected layer of the secure context, partly covering the panel
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(48), .h(48),
               .protect(1'b1), .border(32'h0000_0000));
    make_homography(h, -6.0, 0.9, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(16), .y0(8), .x1(48), .y1(56));

    note("non-secure display");
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
    if (env.protected_checked == 0) begin
      env.check_fail("the model marked no pixel protected, so blanking was not exercised");
    end

    // The first frame after the change may mix both settings, so check the next.
    note("secure display");
    env.set_disp_secure(1'b1);
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  task automatic test_reset_mid();
    hmat_t h;
    logic [31:0] data;
    watchdog_cycles = 300_000;
    strict_reset_ports = 1'b1;
    single_layer_setup(64, 64, 6.0, 1.2);
    run_frames(1, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));

    // reset in the middle of the next frame with reads in flight
    wait_cycles(4_000);
    note($sformatf("reads outstanding at reset: %0d", mem.outstanding_reads()));
    block_reset(8, 1'b1);

    // every register back at its reset value
    note("reset values");
    apb.post_read_check(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, APB_PRIV_SECURE, "ID");
    apb.post_read_check(env.gaddr(G_CTRL), 32'h0, 32'hF, APB_PRIV_SECURE, "CTRL");
    apb.post_read_check(env.gaddr(G_STATUS), 32'h1, 32'h1, APB_PRIV_SECURE, "STATUS");
    apb.post_read_check(env.gaddr(G_PANEL_SIZE), 32'h0870_0870, 32'h0FFF_0FFF, APB_PRIV_SECURE,
                        "PANEL_SIZE");
    apb.post_read_check(env.gaddr(G_LEAD_TARGET), 32'd6, 32'hF, APB_PRIV_SECURE, "LEAD_TARGET");
    apb.post_read_check(env.gaddr(G_CYCLES_PER_US), 32'd450, 32'hFFF, APB_PRIV_SECURE, "CYCLES_PER_US");
    apb.post_read_check(env.gaddr(G_W_THRESH), 32'h100, 32'hFFFF_FFFF, APB_PRIV_SECURE, "W_THRESH");
    apb.post_read_check(env.gaddr(G_UNDERRUN_COLOR), 32'h0, 32'h3FFF_FFFF, APB_PRIV_SECURE,
                        "UNDERRUN_COLOR");
    apb.post_read_check(env.gaddr(G_IRQ_STATUS), 32'h0, 32'hF, APB_PRIV_SECURE, "IRQ_STATUS");
    apb.post_read_check(env.gaddr(G_POSE_COMMIT), 32'h0, 32'h3, APB_PRIV_SECURE, "POSE_COMMIT");
    apb.post_read_check(env.gaddr(G_FRAME_COUNT), 32'h0, 32'hFFFF_FFFF, APB_PRIV_SECURE, "FRAME_COUNT");
    apb.post_read_check(env.gaddr(G_SLOT_OWNER), 32'h0, 32'hFFFF_FFFF, APB_PRIV_SECURE, "SLOT_OWNER");
    apb.post_read_check(env.gaddr(G_SHARP0_K1), 32'h1, 32'hFFFF_FFFF, APB_PRIV_SECURE, "SHARP0_K1");
    apb.post_read_check(env.gaddr(G_POSE_BASE + P_H0), 32'h0, 32'hFFFF_FFFF, APB_PRIV_SECURE, "H0");
    apb.post_read_check(env.caddr(0, C_CTRL), 32'h0, 32'h1, APB_PRIV_SECURE, "C_CTRL");
    apb.post_read_check(env.caddr(0, C_POLICY), 32'h0000_FF01, 32'h1_FFFF, APB_PRIV_SECURE, "C_POLICY");
    apb.post_read_check(env.caddr(0, C_STREAM), 32'h0, 32'h7FF, APB_PRIV_SECURE, "C_STREAM");
    apb.post_read_check(env.caddr(0, C_CAP), 32'h0000_80FF, 32'hFFFF, APB_PRIV_SECURE, "C_CAP");
    apb.post_read_check(env.caddr(0, C_STATUS), 32'h0, 32'hF, APB_PRIV_SECURE, "C_STATUS");
    apb.post_read_check(env.caddr(0, C_RING_CONS), 32'h0, 32'hFFFF, APB_PRIV_SECURE, "C_RING_CONS");
    reg_read(env.bind_addr(0, 0, B_CTRL), data, APB_PRIV_SECURE, 1'b1);

    // a fresh frame with a new pose
    note("fresh start");
    single_layer_setup(64, 64, -4.0, 0.9);
    run_frames(2, .hz(120));
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // Each reset is followed by an access whose setup phase is the first cycle
  // after the edge that samples reset high.
  task automatic test_apb_after_reset();
    logic [31:0] data;
    int pitch = 320;
    watchdog_cycles = 300_000;
    strict_reset_ports = 1'b1;

    note("read in the first cycle");
    block_reset(4, 1'b1);
    apb.post_read_check(env.gaddr(G_ID), SLR_ID_VALUE, 32'hFFFF_FFFF, APB_PRIV_SECURE, "ID");
    apb.post_read_check(env.gaddr(G_STATUS), 32'h1, 32'h1, APB_PRIV_SECURE, "STATUS");
    apb_flush();

    note("write in the first cycle");
    block_reset(4, 1'b1);
    env.reg_write(env.gaddr(G_BG_COLOR0), pix_word(1, 2, 3));
    apb.post_read_check(env.gaddr(G_BG_COLOR0), pix_word(1, 2, 3), 32'h3FFF_FFFF, APB_PRIV_SECURE,
                             "BG_COLOR0");
    apb_flush();

    // The ring base resets to zero with one entry, so the descriptor goes to
    // address 0 and is valid whenever the engine fetches it.
    note("doorbell in the first cycle");
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < pitch / 4; x++) begin
        slr_tb_mem_pkg::write32(WB_DST + y * pitch + 4 * x, 32'hA5A5_A5A5);
      end
    end
    block_reset(4, 1'b1);
    env.ring_size_log2[1] = 0;
    env.ring_base[1] = 0;
    env.add_rd_range(0, 64, 1, -1, "ring of ctx 1");
    job_submit(1, .kind(WRITEBACK), .dst(WB_DST), .scale(FULL), .eye(LEFT), .fmt(RGBA8),
               .pitch(pitch), .tag(16'h5A), .doorbell(1'b1));
    apb.post_read_check(env.caddr(1, C_RING_PROD), 32'h1, 32'hFFFF, APB_PRIV_SECURE,
                        "C_RING_PROD");

    // The display belongs to context 0. The job's context 1 becomes best-effort
    // and keeps its reset stream (ID 0, secure), so an early fetch matches too.
    single_layer_setup(64, 64, 5.0, 1.0);
    ctx_open(1, .weight(1), .ways(8'b1111_0000), .sid(8'h00), .prot(SECURE),
             .best_effort(1'b1));
    foreach (env.rd_ranges[i]) begin
      if (env.rd_ranges[i].eye == LEFT) begin
        env.rd_ranges[i].owners |= 8'h2;
      end
    end
    run_frames(1, .hz(120));

    // wait for the job, about ten frames at most
    for (int poll = 0; poll < 200; poll++) begin
      reg_read(env.caddr(1, C_RING_CONS), data);
      if (data[15:0] == 16'd1) begin
        break;
      end
      wait_cycles(500);
    end
    if (data[15:0] != 16'd1) begin
      logic [31:0] status;
      logic [31:0] fault;
      reg_read(env.caddr(1, C_STATUS), status);
      reg_read(env.caddr(1, C_FAULT_CODE), fault);
      env.check_fail($sformatf("job not done: RING_CONS %0d, C_STATUS 0x%0h, C_FAULT_CODE 0x%0h, %0d writes",
                               data[15:0], status, fault, env.writes_seen));
    end else begin
      note("job done");
      apb.post_read_check(env.caddr(1, C_IRQ_STATUS), 32'h1, 32'h3, APB_PRIV_SECURE,
                          "C_IRQ_STATUS");
      apb.post_read_check(env.caddr(1, C_FAULT_CODE), 32'h0, 32'hF, APB_PRIV_SECURE,
                          "C_FAULT_CODE");
      env.check_writeback(LEFT, WB_DST, pitch, RGBA8, 32'hA5A5_A5A5);
    end
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  // ---------------------------------------------------------------------------
  // pose commit in the last cycle before a slice boundary

  localparam int POSE_LINE_CYCLES = 160;

  int unsigned pose_pix_a[];
  int unsigned pose_pix_b[];
  bit          pose_prot_a[];
  bit          pose_prot_b[];
  hmat_t       pose_a;
  hmat_t       pose_b;

  // Start the engine with pose A and, once frame 0 is out and the cache is
  // warm, commit pose B so that the commit's access phase completes "delay"
  // cycles later. Returns the first slice of frame 1 that uses pose B (4 when
  // none does) and whether every slice matched one pose with A before B.
  task automatic pose_trial(input int delay, output int first_b, output bit valid,
                            output longint unsigned commit_cycle);
    longint unsigned start;
    int frame;
    int slices = 4;
    string bands = "";

    block_reset(4, 1'b1);
    single_layer_setup(64, 64, 0.0, 1.0, .fill(1'b0));
    pose_write(.eye(LEFT), .h(pose_a));
    sink_timing(173, POSE_LINE_CYCLES - 48, 2 * POSE_LINE_CYCLES);
    engine_start(2'b01);
    frame = frames_of(0) + 1;
    apb_flush();
    while (frames_of(0) < frame) begin
      @(posedge clk);
    end
    start = apb.cycle;
    pose_write(.eye(LEFT), .h(pose_b), .commit(1'b0));
    apb_flush();
    if (apb.cycle + 2 > start + delay) begin
      env.check_fail($sformatf("pose trial delay %0d too short for the shadow writes", delay));
    end
    while (apb.cycle + 2 < start + delay) begin
      @(posedge clk);
    end
    apb.write(env.gaddr(G_POSE_COMMIT), 32'h1, 4'hF, APB_PRIV_SECURE);
    commit_cycle = apb.last_done_cycle - start;
    while (frames_of(0) <= frame) begin
      @(posedge clk);
    end

    // classify each slice of frame 1
    valid = 1'b1;
    first_b = slices;
    for (int s = 0; s < slices; s++) begin
      int miss_a = compare_frame(0, frame, pose_pix_a, pose_prot_a, TOL, 16 * s, 16 * s + 16, 1'b1);
      int miss_b = compare_frame(0, frame, pose_pix_b, pose_prot_b, TOL, 16 * s, 16 * s + 16, 1'b1);
      if (miss_a == 0 && miss_b != 0) begin
        bands = {bands, "A"};
        if (first_b != slices) begin
          valid = 1'b0;
        end
      end else if (miss_b == 0 && miss_a != 0) begin
        bands = {bands, "B"};
        if (first_b == slices) begin
          first_b = s;
        end
      end else begin
        bands = {bands, "?"};
        valid = 1'b0;
      end
    end
    note($sformatf("pose trial: commit done %0d cycles after frame 0, slices of frame 1 %s", commit_cycle,
                   bands));
  endtask

  task automatic test_pose_last_cycle();
    ref_eye_t cfg;
    int lo;
    int hi;
    int k_lo;
    int k_hi;
    int k;
    bit valid;
    longint unsigned done_lo;
    longint unsigned done_hi;
    longint unsigned done;
    int trials = 0;
    watchdog_cycles = 800_000;

    // expected frames for both poses
    make_homography(pose_a, 4.0, 1.0, 32.0, 32.0, 40.0, 48.0);
    make_homography(pose_b, -5.0, 1.1, 32.0, 32.0, 43.0, 45.0);
    single_layer_setup(64, 64, 0.0, 1.0);
    cfg = env.active_cfg[0];
    cfg.layer[0].h = pose_a;
    env.render(0, cfg, pose_pix_a, pose_prot_a);
    cfg.layer[0].h = pose_b;
    env.render(0, cfg, pose_pix_b, pose_prot_b);

    // bracket a slice boundary
    lo = 60;
    hi = lo + 36 * POSE_LINE_CYCLES;
    pose_trial(lo, k_lo, valid, done_lo);
    trials++;
    if (!valid) begin
      env.check_fail("frame 1 of the early commit is not split at a slice boundary");
      return;
    end
    pose_trial(hi, k_hi, valid, done_hi);
    trials++;
    if (!valid) begin
      env.check_fail("frame 1 of the late commit is not split at a slice boundary");
      return;
    end
    if (k_hi <= k_lo) begin
      env.check_fail($sformatf("a later commit did not move the switch (slice %0d, then %0d)", k_lo,
                           k_hi));
      return;
    end

    // bisect to the last commit cycle that a slice start still takes
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      pose_trial(mid, k, valid, done);
      trials++;
      if (!valid) begin
        env.check_fail($sformatf("commit at delay %0d tore a slice", mid));
        return;
      end
      if (k == k_lo) begin
        lo = mid;
        done_lo = done;
      end else begin
        hi = mid;
        k_hi = k;
        done_hi = done;
      end
    end
    note($sformatf("after %0d trials: commit done at %0d switches at slice %0d, at %0d at slice %0d",
                   trials, done_lo, k_lo, done_hi, k_hi));
    env.checks_done++;
    if (k_hi != k_lo + 1) begin
      env.check_fail($sformatf("one cycle later the switch moved from slice %0d to %0d", k_lo, k_hi));
    end
    if (done_hi != done_lo + 1) begin
      env.check_fail($sformatf("bracketing commits completed %0d cycles apart", done_hi - done_lo));
    end

    // rerun the last-cycle commit and check the following frame is all pose B
    pose_trial(lo, k, valid, done);
    if (!valid || k != k_lo) begin
      env.check_fail($sformatf("rerun of delay %0d switched at slice %0d, first run %0d", lo, k, k_lo));
    end
    run_frames(1, .hz(120));
    begin
      int unsigned release_pix[];
      bit release_prot[];
      void'(env.render_frame(0, frames_of(0) - 1, cfg, release_pix, release_prot));
      void'(compare_frame(0, frames_of(0) - 1, release_pix, release_prot, TOL));
    end
  endtask

  // ---------------------------------------------------------------------------
  // tests by area

  `include "tests_wb.svh"
  `include "tests_iso.svh"
  `include "tests_mesh.svh"
  `include "tests_corner.svh"
  `include "tests_weak.svh"
  `include "tests_group.svh"
  `include "tests_read.svh"
  `include "tests_review.svh"
`ifdef SLR_TB_ISO
  `include "tests_enable.svh"
  `include "tests_release.svh"
`endif
`ifdef SLR_TB_RANDOM
  `include "tests_random.svh"
  `include "tests_random_iso.svh"
`endif
`ifdef SLR_TB_STALL
  `include "tests_stall.svh"
`endif

  // ---------------------------------------------------------------------------
  // test selection

  initial begin
    bit found;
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

    // Each group of tests is its own build, so no build compiles every test
    // task and the builds can run side by side.
    found = 1'b0;
`ifdef SLR_TB_ISO
    run_iso_test(test_name, found);
    if (!found) run_read_test(test_name, found);
    if (!found) run_review_test(test_name, found);
    if (!found) run_enable_test(test_name, found);
    if (!found) run_release_test(test_name, found);
`elsif SLR_TB_GROUP
    run_group_test(test_name, found);
`elsif SLR_TB_RANDOM
    run_random_test(test_name, found);
`elsif SLR_TB_STALL
    run_stall_test(test_name, found);
`elsif SLR_TB_EDGE
    run_corner_test(test_name, found);
    if (!found) run_weak_test(test_name, found);
`else
    found = 1'b1;
    case (test_name)
      "top_e2e_rgba8": test_e2e_rgba8();
      "top_two_panels": test_two_panels();
      "top_sbs": test_sbs();
      "top_rgb10a2": test_rgb10a2();
      "top_layers": test_layers();
      "top_offpanel": test_offpanel();
      "top_w_border": test_w_border();
      "top_pose_last_cycle": test_pose_last_cycle();
      "top_reset_mid": test_reset_mid();
      "top_apb_after_reset": test_apb_after_reset();
      "top_protected": test_protected();
      default: begin
        found = 1'b0;
        run_wb_test(test_name, found);
        if (!found) run_mesh_test(test_name, found);
      end
    endcase
`endif
    if (!found) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
    finish_test();
  end

endmodule
