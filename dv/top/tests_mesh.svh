// Mesh-mode tests

localparam longint unsigned MESH0 = 40'h81_0000_0000;
localparam longint unsigned MESH1 = 40'h81_0010_0000;
localparam longint unsigned MESH2 = 40'h81_0020_0000;
localparam int unsigned MESH_FILL = 32'hFF10_E020;

// mesh bursts and read data seen on the AXI read port
typedef struct {
  longint unsigned addr;
  int              beats;
  int              sid;
} mesh_burst_t;

mesh_burst_t     mesh_bursts[$];
longint unsigned mesh_watch_lo = 0;
longint unsigned mesh_watch_hi = 0;
bit              mesh_bytes_on = 1'b0;
longint unsigned mesh_rd_bytes = 0;
longint unsigned mesh_ar_bytes = 0;

// Mesh bursts are INCR, one 32-byte vertex a beat, up to 16 beats, and never
// cross a 4 KB boundary.
longint unsigned mesh_lo[$];
longint unsigned mesh_hi[$];
int unsigned     mesh_bursts_checked = 0;
int unsigned     mesh_rule_errors = 0;

function automatic void mesh_track(input longint unsigned base, input int width,
                                   input int height);
  longint unsigned lo = base & 64'hFF_FFFF_FFC0;
  longint unsigned hi = lo + longint'(width / 16 + 1) * (height / 16 + 1) * 32 - 1;
  mesh_lo.push_back(lo);
  mesh_hi.push_back(hi);
  if (hi > 64'hFF_FFFF_FFFF) begin
    mesh_lo.push_back(0);
    mesh_hi.push_back(hi & 64'hFF_FFFF_FFFF);
  end
endfunction

function automatic void mesh_burst_rules(input longint unsigned addr, input int len,
                                        input int size, input int burst);
  foreach (mesh_lo[i]) begin
    if (addr >= mesh_lo[i] && addr <= mesh_hi[i]) begin
      mesh_bursts_checked++;
      if (burst != 1 || size != 5 || addr[4:0] != 0 || len > 15 ||
          (addr & 4095) + 32 * (longint'(len) + 1) > 4096) begin
        mesh_rule_errors++;
        if (mesh_rule_errors <= 5) begin
          env.check_fail($sformatf("mesh burst 0x%010h len %0d size %0d burst %0d breaks the burst rules",
                                   addr, len, size, burst));
        end
      end
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && arvalid && arready) begin
    mesh_burst_rules(longint'(araddr), int'(arlen), int'(arsize), int'(arburst));
    if (longint'(araddr) >= mesh_watch_lo && longint'(araddr) < mesh_watch_hi) begin
      mesh_burst_t burst;
      burst.addr = longint'(araddr);
      burst.beats = int'(arlen) + 1;
      burst.sid = int'(aruser);
      mesh_bursts.push_back(burst);
    end
    if (mesh_bytes_on) begin
      mesh_ar_bytes += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
    end
  end
  if (rst_n && mesh_bytes_on && rvalid && rready) begin
    mesh_rd_bytes += AXI_DATA_W / 8;
  end
end

// ---------------------------------------------------------------------------
// mesh images

function automatic int mesh_expand8(input int value);
  return (value << 2) | (value >> 6);
endfunction

function automatic int mesh_fixed(real value);
  real scaled = value * 65536.0;
  if (scaled >= 2147483647.0) return 32'h7FFF_FFFF;
  if (scaled <= -2147483648.0) return 32'h8000_0000;
  return round_fixed(value, 16);
endfunction

function automatic void mesh_vertex(input longint unsigned base, input int width, input int i,
                                    input int j, input real x[3], input real y[3]);
  longint unsigned addr = (base + (longint'(j) * (width / 16 + 1) + i) * 32) & 64'hFF_FFFF_FFFF;
  for (int c = 0; c < 3; c++) begin
    slr_tb_mem_pkg::write32(addr + 8 * c, mesh_fixed(x[c]));
    slr_tb_mem_pkg::write32(addr + 8 * c + 4, mesh_fixed(y[c]));
  end
  slr_tb_mem_pkg::write32(addr + 24, 32'hDEAD_BEEF);
  slr_tb_mem_pkg::write32(addr + 28, 32'h0BAD_F00D);
endfunction

// Write a panel mesh with radial distortion k (r = 1 at the half width),
// a scale per channel for lateral colour and an offset per channel in pixels.
function automatic void mesh_barrel(input longint unsigned base, input int width, input int height,
                                    input real k, input real scale[3], input real dx[3],
                                    input real dy[3]);
  real cx = width / 2.0;
  real cy = height / 2.0;
  for (int j = 0; j <= height / 16; j++) begin
    for (int i = 0; i <= width / 16; i++) begin
      real ox = 16.0 * i - cx;
      real oy = 16.0 * j - cy;
      real r2 = (ox * ox + oy * oy) / (cx * cx);
      real x[3];
      real y[3];
      for (int c = 0; c < 3; c++) begin
        x[c] = cx + ox * (1.0 + k * r2) * scale[c] + dx[c];
        y[c] = cy + oy * (1.0 + k * r2) * scale[c] + dy[c];
      end
      mesh_vertex(base, width, i, j, x, y);
    end
  end
  mesh_track(base, width, height);
  note($sformatf("mesh at 0x%010h: %0dx%0d vertices, k %0.3f", base, width / 16 + 1,
                 height / 16 + 1, k));
endfunction

function automatic void mesh_reference_barrel(input longint unsigned base, input int width,
                                              input int height);
  real scale[3] = '{1.02, 1.0, 0.98};
  real zero[3] = '{0.0, 0.0, 0.0};
  mesh_barrel(base, width, height, 0.12, scale, zero, zero);
endfunction

// ---------------------------------------------------------------------------
// helpers

// Bind layer 0 of the left eye to ctx 0 over a panel-sized RGBA8 texture.
task automatic mesh_single_setup(input int width, input int height, input longint unsigned mesh,
                                 input real angle = 4.0, input int out_cap = 48);
  hmat_t h;
  int tex_w = width + width / 4;
  int tex_h = height + height / 4;
  int pitch = ((4 * tex_w + 63) / 64) * 64;
  panel_setup(width, height);
  env.bg_color(LEFT, pix_word(40, 80, 120));
  env.fill_texture(RGBA8, TEX0, pitch, tex_w, tex_h, 2);
  ctx_open(0, .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE), .out_cap(out_cap),
           .fill(MESH_FILL));
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(pitch), .w(tex_w),
             .h(tex_h), .mesh(mesh), .warp(mesh != 0 ? MESH : HOMOGRAPHY),
             .border(32'hFF30_A050));
  make_homography(h, angle, 1.0, width / 2.0, height / 2.0, tex_w / 2.0, tex_h / 2.0);
  pose_write(.eye(LEFT), .h(h));
endtask

function automatic int mesh_fill_beats(input int eye, input int frame);
  int unsigned pix[];
  int count = 0;
  bit got = (eye == 0) ? sink0.get_frame(frame, pix) : sink1.get_frame(frame, pix);
  if (!got) return -1;
  for (int i = 0; i + 1 < pix.size(); i += 2) begin
    if (pix[i] == env.underrun_color && pix[i + 1] == env.underrun_color) count++;
  end
  return count;
endfunction

task automatic mesh_report_fill(input int eye, input int frames);
  for (int f = 0; f < frames; f++) begin
    note($sformatf("eye %0d frame %0d: %0d beats of underrun fill", eye, f,
                   mesh_fill_beats(eye, f)));
  end
endtask

// Which of two expected frames a held frame equals: 0 for A, 1 for B, -1 for neither.
function automatic int mesh_frame_class(input int eye, input int frame, input int unsigned pix_a[],
                                        input bit prot_a[], input int unsigned pix_b[],
                                        input bit prot_b[]);
  int miss_a = compare_frame(eye, frame, pix_a, prot_a, TOL, 0, -1, 1'b1);
  int miss_b = compare_frame(eye, frame, pix_b, prot_b, TOL, 0, -1, 1'b1);
  if (miss_a == 0 && miss_b != 0) return 0;
  if (miss_b == 0 && miss_a != 0) return 1;
  return -1;
endfunction

// ---------------------------------------------------------------------------
// tests

// A homography-only layer of ctx 0 under a translucent mesh-mode layer of ctx 1
task automatic test_mesh_two_layers();
  hmat_t h;
  watchdog_cycles = 300_000;
  panel_setup(64, 64);
  env.bg_color(LEFT, pix_word(100, 0, 200));
  env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
  env.fill_texture(RGBA8, TEX1, 384, 80, 80, 1);
  mesh_reference_barrel(MESH0, 64, 64);
  ctx_open(0, .ways(8'b0000_1111), .sid(8'h30), .prot(NONSECURE), .out_cap(48));
  ctx_open(1, .ways(8'b1111_0000), .sid(8'h31), .prot(NONSECURE), .out_cap(48));
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
  layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(384), .w(80), .h(80),
             .mesh(MESH0), .border(32'h8040_2010));
  make_homography(h, 5.0, 1.0, 32.0, 32.0, 40.0, 40.0);
  pose_write(.eye(LEFT), .h(h), .layer(0));
  make_homography(h, -7.0, 1.1, 32.0, 32.0, 40.0, 40.0);
  pose_write(.eye(LEFT), .h(h), .layer(1), .x0(6), .y0(3), .x1(60), .y1(61));
  run_frames(3, .hz(120));
  mesh_report_fill(0, 3);
  for (int f = 0; f < 3; f++) begin
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(f));
  end
endtask

// One mesh layer with per-channel offsets of 1 to 2 pixels, or none, every
// frame checked
task automatic test_mesh_ca(input bit offsets);
  real scale[3] = '{1.0, 1.0, 1.0};
  real dx[3] = '{1.5, 0.0, -2.0};
  real dy[3] = '{1.0, 0.0, -1.25};
  watchdog_cycles = 300_000;
  if (!offsets) begin
    dx = '{0.0, 0.0, 0.0};
    dy = '{0.0, 0.0, 0.0};
  end
  mesh_barrel(MESH0, 64, 64, 0.0, scale, dx, dy);
  mesh_single_setup(64, 64, MESH0);
  run_frames(3, .hz(120));
  mesh_report_fill(0, 3);
  for (int f = 0; f < 3; f++) begin
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(f));
  end
endtask

// Vertices far outside the texture give the border colour, and the extreme
// vertex values saturate the position.
task automatic test_mesh_border();
  int unsigned pix[];
  bit prot[];
  int border_count = 0;
  real scale[3] = '{1.01, 1.0, 0.99};
  real zero[3] = '{0.0, 0.0, 0.0};
  watchdog_cycles = 300_000;
  mesh_barrel(MESH0, 64, 64, 0.05, scale, zero, zero);

  // send the left two columns far left and the bottom-right corner to the register limits
  for (int j = 0; j <= 4; j++) begin
    for (int i = 0; i < 2; i++) begin
      real x[3] = '{-3000.0, -3100.0, -2900.0};
      real y[3] = '{16.0 * j, 16.0 * j + 1.0, 16.0 * j - 1.0};
      mesh_vertex(MESH0, 64, i, j, x, y);
    end
  end
  begin
    real x[3] = '{40000.0, -40000.0, 32767.99};
    real y[3] = '{40000.0, -40000.0, -32768.0};
    mesh_vertex(MESH0, 64, 4, 4, x, y);
  end

  mesh_single_setup(64, 64, MESH0);
  run_frames(2, .hz(120));
  check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(1));

  // the model must show both border and sampled pixels
  env.render(0, env.active_cfg[0], pix, prot);
  foreach (pix[i]) begin
    if (pix[i] == pix_word(mesh_expand8(8'h50), mesh_expand8(8'hA0), mesh_expand8(8'h30))) border_count++;
  end
  note($sformatf("%0d of %0d pixels show the border colour", border_count, pix.size()));
  if (border_count == 0 || border_count == pix.size()) begin
    env.check_fail("the mesh does not split the panel into border and sampled pixels");
  end
endtask

// Mesh-mode layers that cover no panel pixel beside a visible homography layer
task automatic test_mesh_offpanel();
  hmat_t h;
  watchdog_cycles = 300_000;
  mesh_reference_barrel(MESH0, 64, 64);
  mesh_reference_barrel(MESH1, 64, 64);
  mesh_reference_barrel(MESH2, 64, 64);
  single_layer_setup(64, 64, 2.0, 1.0);
  env.fill_texture(RGBA8, TEX1, 256, 64, 64, 0);
  make_homography(h, 0.0, 1.0, 32.0, 32.0, 32.0, 32.0);
  layer_bind(0, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(64), .h(64),
             .mesh(MESH0));
  pose_write(.eye(LEFT), .h(h), .layer(1), .x0(80), .y0(8), .x1(120), .y1(40));
  layer_bind(0, .eye(LEFT), .layer(2), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(64), .h(64),
             .mesh(MESH1));
  pose_write(.eye(LEFT), .h(h), .layer(2), .x0(0), .y0(100), .x1(64), .y1(120));
  layer_bind(0, .eye(LEFT), .layer(3), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(64), .h(64),
             .mesh(MESH2));
  pose_write(.eye(LEFT), .h(h), .layer(3), .x0(20), .y0(10), .x1(20), .y1(40));
  run_frames(3, .hz(120));
  mesh_report_fill(0, 3);
  check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(1));
  check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(2));

  // report the reads of layers that cover nothing
  foreach (env.rd_ranges[i]) begin
    note($sformatf("%s: %0d reads", env.rd_ranges[i].what, env.rd_ranges[i].reads));
  end
endtask

// Change the binding of layer 0 while a frame runs and check that every
// following frame shows exactly the old or the new binding, old before new.
task automatic mesh_rebind_step(input string what, input longint unsigned mesh,
                                input int tex_w, input int tex_h, input int pitch);
  ref_eye_t cfg_old;
  int unsigned pix_old[];
  int unsigned pix_new[];
  bit prot_old[];
  bit prot_new[];
  int first;
  int seen_new = -1;
  string classes = "";

  cfg_old = env.active_cfg[0];
  env.render(0, cfg_old, pix_old, prot_old);

  // rebind in the middle of a frame
  wait_cycles(3_000);
  first = frames_of(0) + 1;
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(pitch), .w(tex_w),
             .h(tex_h), .mesh(mesh), .warp(mesh != 0 ? MESH : HOMOGRAPHY),
             .border(32'hFF30_A050));
  apb_flush();
  env.render(0, env.active_cfg[0], pix_new, prot_new);
  run_frames(3, .hz(120));

  // classify the frame in flight at the request and the two after it
  env.checks_done++;
  for (int f = first - 1; f < frames_of(0); f++) begin
    int k = mesh_frame_class(0, f, pix_old, prot_old, pix_new, prot_new);
    classes = {classes, k == 0 ? "o" : (k == 1 ? "N" : "?")};
    if (k < 0) begin
      env.check_fail($sformatf("%s: frame %0d equals neither binding", what, f));
      void'(compare_frame(0, f, pix_new, prot_new, TOL));
    end else if (k == 1 && seen_new < 0) begin
      seen_new = f;
    end else if (k == 0 && seen_new >= 0) begin
      env.check_fail($sformatf("%s: frame %0d shows the old binding after frame %0d", what, f,
                               seen_new));
    end
  end
  note($sformatf("%s: frames %0d to %0d are %s (o old, N new)", what, first - 1,
                 frames_of(0) - 1, classes));
  if (seen_new < 0) begin
    env.check_fail($sformatf("%s: the new binding never showed", what));
  end else if (seen_new > first + 1) begin
    env.check_fail($sformatf("%s: the new binding first showed in frame %0d, requested before frame %0d ended",
                             what, seen_new, first - 1));
  end
endtask

task automatic test_mesh_rebind();
  real scale[3] = '{1.0, 1.0, 1.0};
  real dx[3] = '{3.0, 2.0, 1.0};
  real dy[3] = '{-2.0, -1.0, 0.0};
  int tex_w = 80;
  int tex_h = 80;
  int pitch = 320;
  watchdog_cycles = 600_000;
  mesh_reference_barrel(MESH0, 64, 64);
  mesh_barrel(MESH1, 64, 64, -0.08, scale, dx, dy);
  mesh_single_setup(64, 64, 0, 6.0);
  run_frames(2, .hz(120));
  check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(1));

  note("mesh mode on");
  mesh_rebind_step("mesh on", MESH0, tex_w, tex_h, pitch);
  note("mesh moved");
  mesh_rebind_step("mesh moved", MESH1, tex_w, tex_h, pitch);
  note("mesh mode off");
  mesh_rebind_step("mesh off", 0, tex_w, tex_h, pitch);
endtask

// A mesh read of ctx 1 answered with an error response. Vertex row 4 fails,
// which slice 3 uses and which is read while slice 2 runs. Quads of slice 1
// can still wait on ctx 1's texel reads when the error returns, and those
// complete with the fill colour as any quad waiting on a faulted context.
task automatic test_mesh_read_error(input bit [1:0] resp);
  hmat_t h;
  ref_eye_t cfg;
  int unsigned pix_run[];
  int unsigned pix_halt[];
  int unsigned seen[];
  bit prot_run[];
  bit prot_halt[];
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  longint unsigned fault_addr;
  longint unsigned err_lo;
  longint unsigned err_hi;
  int unsigned reads_after_halt;
  int first_fill_x = -1;
  int first_fill_y = -1;
  int fault_line = -1;
  int mixed = 0;
  int late_run = 0;
  bit burst_found = 1'b0;
  localparam bit [7:0] SID0 = 8'h60;
  localparam bit [7:0] SID1 = 8'h61;
  localparam int unsigned FILL1 = 32'hFF20_80C0;
  watchdog_cycles = 400_000;

  panel_setup(64, 64);
  env.bg_color(LEFT, pix_word(100, 0, 200));
  env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
  env.fill_texture(RGBA8, TEX1, 384, 80, 80, 2);
  mesh_reference_barrel(MESH0, 64, 64);
  err_lo = MESH0 + 4 * 5 * 32;
  err_hi = err_lo + 5 * 32 - 1;
  slr_tb_mem_pkg::add_err_range(err_lo, err_hi, resp);
  mesh_watch_lo = MESH0;
  mesh_watch_hi = MESH0 + 25 * 32;
  ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE), .out_cap(48));
  ctx_open(1, .ways(8'b1111_0000), .sid(SID1), .prot(NONSECURE), .out_cap(48), .fill(FILL1));
  env.reg_write(env.caddr(0, C_IRQ_ENABLE), 32'h7);
  env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h7);

  // full-panel homography layer of ctx 0 under a mesh layer of ctx 1
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
  layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(384), .w(80), .h(80),
             .mesh(MESH0), .border(32'h4020_1008));
  make_homography(h, 4.0, 1.0, 32.0, 32.0, 40.0, 40.0);
  pose_write(.eye(LEFT), .h(h), .layer(0));
  make_homography(h, -6.0, 1.0, 32.0, 32.0, 40.0, 40.0);
  pose_write(.eye(LEFT), .h(h), .layer(1), .x0(10), .y0(0), .x1(54), .y1(64));
  env.render(0, env.active_cfg[0], pix_run, prot_run);
  cfg = env.active_cfg[0];
  cfg.ctx_halted[1] = 1'b1;
  env.render(0, cfg, pix_halt, prot_halt);

  // note where the sink is when ctx 1 raises its interrupt
  fork
    begin
      wait (ctx_irq[1] === 1'b1);
      fault_line = sink0.line;
      note($sformatf("ctx 1 interrupt while the sink sends line %0d", fault_line));
    end
  join_none

  // run the first frame, which takes the fault
  run_frames(1, .hz(120));

  // check the fault record of both contexts
  note("fault record");
  apb.post_read_check(env.caddr(1, C_STATUS), 32'h3, 32'hF, APB_PRIV_SECURE, "ctx 1 C_STATUS");
  apb.post_read_check(env.caddr(1, C_FAULT_CODE),
                      resp == AXI_RESP_SLVERR ? 32'(FAULT_RD_SLVERR) : 32'(FAULT_RD_DECERR),
                      32'hF, APB_PRIV_SECURE, "ctx 1 C_FAULT_CODE");
  apb.post_read_check(env.caddr(1, C_IRQ_STATUS), 32'h2, 32'h7, APB_PRIV_SECURE,
                      "ctx 1 C_IRQ_STATUS");
  apb.post_read_check(env.caddr(0, C_STATUS), 32'h1, 32'hF, APB_PRIV_SECURE, "ctx 0 C_STATUS");
  apb.post_read_check(env.caddr(0, C_FAULT_CODE), 32'h0, 32'hF, APB_PRIV_SECURE,
                      "ctx 0 C_FAULT_CODE");
  reg_read(env.caddr(1, C_FAULT_ADDR_LO), addr_lo);
  reg_read(env.caddr(1, C_FAULT_ADDR_HI), addr_hi);
  fault_addr = {addr_hi[7:0], addr_lo};

  // the fault address is the start of a mesh burst of ctx 1 that met the failing row
  env.checks_done++;
  foreach (mesh_bursts[i]) begin
    note($sformatf("mesh burst 0x%010h, %0d beats, sid 0x%02h", mesh_bursts[i].addr,
                   mesh_bursts[i].beats, mesh_bursts[i].sid));
    if (mesh_bursts[i].addr == fault_addr && mesh_bursts[i].sid == SID1 &&
        fault_addr <= err_hi && fault_addr + 32 * mesh_bursts[i].beats > err_lo) begin
      burst_found = 1'b1;
    end
  end
  note($sformatf("ctx 1 fault address 0x%010h, failing row 0x%010h to 0x%010h", fault_addr,
                 err_lo, err_hi));
  if (!burst_found) begin
    env.check_fail($sformatf("C_FAULT_ADDR 0x%010h is not the start of a mesh burst over the failing row",
                             fault_addr));
  end
  if (ctx_irq !== 8'b0000_0010) begin
    env.check_fail($sformatf("o_ctx_irq is %08b, expected only ctx 1", ctx_irq));
  end

  // Walk the quads in issue order. Slice 0 runs and slice 3 is filled. In
  // between, the fill may start at any quad and, once shown, holds.
  env.checks_done++;
  if (!sink0.get_frame(0, seen)) begin
    env.check_fail("frame 0 is not held by the sink");
  end else begin
    for (int y = 0; y < 64; y += 2) begin
      for (int x = 0; x < 64; x += 2) begin
        bit run = 1'b1;
        bit halt = 1'b1;
        bit shown = 1'b0;
        for (int row = 0; row < 2; row++) begin
          int i = 64 * (y + row) + x;
          if (seen[i] == env.underrun_color && seen[i + 1] == env.underrun_color) continue;
          shown = 1'b1;
          run &= seen[i] == pix_run[i] && seen[i + 1] == pix_run[i + 1];
          halt &= seen[i] == pix_halt[i] && seen[i + 1] == pix_halt[i + 1];
        end
        if (!shown) continue;
        if (halt && !run && first_fill_y < 0) begin
          first_fill_x = x;
          first_fill_y = y;
        end
        if ((!run && !halt) || (y < 16 && !run) || (y >= 48 && !halt)) begin
          mixed++;
          if (mixed <= 5) begin
            $display("  frame 0 quad (%0d,%0d): 0x%08h 0x%08h, running 0x%08h, halted 0x%08h", x,
                     y, seen[64*y+x], seen[64*y+x+1], pix_run[64*y+x], pix_halt[64*y+x]);
          end
        end else if (run && !halt && first_fill_y >= 0) begin
          late_run++;
        end
      end
    end
    note($sformatf("frame 0: fill colour from quad (%0d,%0d), slice %0d", first_fill_x,
                   first_fill_y, first_fill_y / 16));
    if (mixed != 0) begin
      env.check_fail($sformatf("frame 0: %0d quads differ from the running and halted models by slice",
                               mixed));
    end
    if (late_run != 0) begin
      env.check_fail($sformatf("frame 0: %0d quads run after the fill colour showed", late_run));
    end
    if (first_fill_y < 0) begin
      env.check_fail("frame 0 never shows the fill colour of ctx 1");
    end
    if (fault_line < 0) begin
      env.check_fail("ctx 1 raised no interrupt in frame 0");
    end
  end

  // run two more frames with ctx 1 halted
  reads_after_halt = mem.reads_of_user[SID1];
  run_frames(2, .hz(120));
  env.checks_done++;
  if (mem.reads_of_user[SID1] != reads_after_halt) begin
    env.check_fail($sformatf("halted ctx 1 issued %0d reads", mem.reads_of_user[SID1] -
                             reads_after_halt));
  end
  note($sformatf("reads of ctx 0 %0d, of ctx 1 %0d in all", mem.reads_of_user[SID0],
                 mem.reads_of_user[SID1]));
  void'(compare_frame(0, 1, pix_halt, prot_halt, TOL));
  void'(compare_frame(0, 2, pix_halt, prot_halt, TOL));
endtask

// A mesh base with bits 5:0 set and vertex addresses that wrap past 2^40
task automatic test_mesh_wrap();
  localparam longint unsigned TOP_BASE = 40'hFF_FFFF_FF40;
  int unsigned top_reads = 0;
  int unsigned wrapped_reads = 0;
  watchdog_cycles = 300_000;
  mesh_reference_barrel(TOP_BASE, 64, 64);
  mesh_single_setup(64, 64, TOP_BASE + 40'h15);

  // The harness registers the mesh from the unaligned base, so add the rest.
  env.add_rd_range(TOP_BASE, 192, 0, LEFT, "mesh below 2^40");
  env.add_rd_range(0, 25 * 32, 0, LEFT, "mesh past 2^40");
  run_frames(2, .hz(120));
  check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(1));

  foreach (env.rd_ranges[i]) begin
    if (env.rd_ranges[i].what == "mesh past 2^40") begin
      wrapped_reads += env.rd_ranges[i].reads;
    end else if (env.rd_ranges[i].what != "slot 0 texture") begin
      top_reads += env.rd_ranges[i].reads;
    end
  end
  note($sformatf("%0d mesh reads below 2^40, %0d from address 0 on", top_reads, wrapped_reads));
  env.checks_done++;
  if (wrapped_reads == 0 || top_reads == 0) begin
    env.check_fail("the mesh reads did not wrap from the top of the address space to address 0");
  end
endtask

// Writeback jobs of a best-effort context over an eye whose layer is in mesh
// mode, at scales 1, 1/2 and 1/8, while the eye displays. At 1/8 one tile
// spans every vertex column of the 64-pixel panel.
task automatic test_mesh_writeback();
  scale_e scales[3] = '{FULL, HALF, EIGHTH};
  watchdog_cycles = 1_500_000;
  mesh_reference_barrel(MESH0, 64, 64);
  mesh_single_setup(64, 64, MESH0);
  wb_job_ctx(2, 8'h72, NONSECURE);
  run_frames(1);

  for (int i = 0; i < 3; i++) begin
    int width = 64 >> scales[i];
    int height = 64 >> scales[i];
    int pitch = ((4 * width + 63) / 64) * 64;
    longint unsigned dst = WB_IMAGES + 64'(i) * 64'h10_0000;
    string what = $sformatf("mesh job %0d (scale 1/%0d)", i, 1 << scales[i]);
    bit done;
    note($sformatf("%s to 0x%010h, pitch %0d", what, dst, pitch));
    wb_submit(2, LEFT, scales[i], RGBA8, dst, pitch, 16'h200 + i);
    wb_wait(2, i + 1, 200, done);
    if (!done) begin
      env.check_fail($sformatf("%s did not complete", what));
      break;
    end
    wb_check_done(2, i + 1, width, height, what);
    void'(env.check_wb_image(what, env.active_cfg[0], scales[i], RGBA8, 2, dst, pitch,
                             WB_GUARD));
    wb_clear_done(2);
  end

  // the display after the jobs
  run_frames(2);
  check_frame(.eye(LEFT), .tol_lsb(TOL));
endtask

// Both outputs drain one beat per clock through active lines with no
// horizontal blank, which asks one slot per clock of the engine with one layer
// per eye. The layers minify a small texture area that stays in the cache, so
// memory does not limit the rate. Two warm frames of 256 lines with no
// underrun beat show that the rate was held, within the scheduler's lead of
// LEAD_TARGET lines. The +MESH_HEIGHT and +MESH_HBLANK plusargs change the
// frame height and the blank. Note that once an output falls behind, every later pixel
// of the frame arrives too late and is dropped, so a shortfall fills most of
// a frame.
task automatic test_mesh_rate(input bit mesh_on);
  hmat_t h;
  real demand;
  localparam int WIDTH = 256;
  int height = 256;
  int hblank = 0;
  int late;
  localparam int TEX_W = 288;
  localparam int TEX_H = 96;
  localparam int PITCH = 4 * TEX_W;
  watchdog_cycles = 400_000;

  void'($value$plusargs("MESH_HEIGHT=%d", height));
  panel_setup(WIDTH, height);
  env.bg_color(LEFT, pix_word(10, 20, 30));
  env.bg_color(RIGHT, pix_word(30, 20, 10));
  env.fill_texture(RGBA8, TEX0, PITCH, TEX_W, TEX_H, 0);
  env.fill_texture(RGBA8, TEX1, PITCH, TEX_W, TEX_H, 2);
  if (mesh_on) begin
    mesh_reference_barrel(MESH0, WIDTH, height);
    mesh_reference_barrel(MESH1, WIDTH, height);
  end
  ctx_open(0, .ways(8'b0000_1111), .sid(8'h70), .prot(NONSECURE), .out_cap(64), .mshr_cap(64));
  ctx_open(1, .ways(8'b1111_0000), .sid(8'h71), .prot(NONSECURE), .out_cap(64), .mshr_cap(64));
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(PITCH), .w(TEX_W),
             .h(TEX_H), .mesh(mesh_on ? MESH0 : 0), .warp(mesh_on ? MESH : HOMOGRAPHY));
  layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(PITCH), .w(TEX_W),
             .h(TEX_H), .mesh(mesh_on ? MESH1 : 0), .warp(mesh_on ? MESH : HOMOGRAPHY));
  make_homography(h, 5.0, 0.25, WIDTH / 2.0, height / 2.0, TEX_W / 2.0, TEX_H / 2.0);
  pose_write(.eye(LEFT), .h(h));
  make_homography(h, -5.0, 0.25, WIDTH / 2.0, height / 2.0, TEX_W / 2.0, TEX_H / 2.0);
  pose_write(.eye(RIGHT), .h(h));

  // one beat per clock on each output during active lines
  void'($value$plusargs("MESH_HBLANK=%d", hblank));
  sink_timing(256, hblank, 12 * (WIDTH / 2 + hblank));
  demand = real'(WIDTH / 2) / real'(WIDTH / 2 + hblank);
  run_frames(3);
  mesh_report_fill(0, 3);
  mesh_report_fill(1, 3);
  late = mesh_fill_beats(0, 1) + mesh_fill_beats(0, 2) + mesh_fill_beats(1, 1) +
         mesh_fill_beats(1, 2);
  $display("%s mode, %0d lines at %0.3f slots per clock over active lines: %0d underrun beats after the first frame",
           mesh_on ? "mesh" : "homography", height, demand, late);
  if (late == 0) begin
    note($sformatf("with a lead of at most %0d lines the engine held %0.3f slots per clock or more",
                   RST_LEAD_TARGET, demand * real'(height - int'(RST_LEAD_TARGET)) / real'(height)));
  end
  for (int f = 1; f < 3; f++) begin
    check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(f));
    check_frame(.eye(RIGHT), .tol_lsb(TOL), .frame(f));
  end
endtask

// Read bytes per output pixel of a full-width mesh layer, as top_bytes_0deg
// and top_bytes_10deg measure them in homography mode.
task automatic test_mesh_bytes(input int angle);
  hmat_t h;
  int unsigned exp_pix[];
  bit exp_prot[];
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

  panel_setup(WIDTH, HEIGHT);
  env.bg_color(LEFT, pix_word(40, 80, 120));
  env.fill_texture(RGB10A2, TEX0 + longint'(BAND_LO) * PITCH, PITCH, TEX_SIZE, BAND_ROWS, 0);
  mesh_reference_barrel(MESH0, WIDTH, HEIGHT);
  note("texture and mesh written");
  ctx_open(0, .weight(1), .ways(8'hFF), .sid(8'h23), .prot(NONSECURE), .out_cap(128),
           .mshr_cap(128));
  layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGB10A2), .base(TEX0), .pitch(PITCH),
             .w(TEX_SIZE), .h(TEX_SIZE), .mesh(MESH0), .border(32'hFF30_6090));
  make_homography(h, real'(angle), 1.0 / 1.3, WIDTH / 2.0, HEIGHT / 2.0, TEX_SIZE / 2.0,
                  TEX_SIZE / 2.0);
  pose_write(.eye(LEFT), .h(h));
  sink_timing(173, 67, 3334);

  // count from the start, then over the frames after the first
  mesh_bytes_on = 1'b1;
  run_frames(1);
  first_bytes = mesh_rd_bytes;
  mesh_rd_bytes = 0;
  mesh_ar_bytes = 0;
  for (int f = 1; f <= MEASURED_FRAMES; f++) begin
    longint unsigned frame_start = mesh_rd_bytes;
    run_frames(1);
    note($sformatf("frame %0d: %0d read bytes, %0.2f per output pixel", f,
                   mesh_rd_bytes - frame_start,
                   real'(mesh_rd_bytes - frame_start) / real'(WIDTH * HEIGHT)));
  end
  mesh_bytes_on = 1'b0;
  pixels = longint'(MEASURED_FRAMES) * WIDTH * HEIGHT;
  $display("read bytes per output pixel in mesh mode at %0d degrees: %0.2f", angle,
           real'(mesh_rd_bytes) / real'(pixels));
  note($sformatf("requested bytes per output pixel %0.2f, first frame %0.2f, mesh %0.2f",
                 real'(mesh_ar_bytes) / real'(pixels), real'(first_bytes) / real'(WIDTH * HEIGHT),
                 real'(32 * 2 * (WIDTH / 16 + 1)) / real'(16 * WIDTH)));
  if (mesh_rd_bytes == 0) begin
    env.check_fail("no read data counted");
  end

  note("rendering the model frame");
  env.render(0, env.active_cfg[0], exp_pix, exp_prot);
  void'(compare_frame(0, frames_of(0) - 2, exp_pix, exp_prot, TOL));
  void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
endtask

// ---------------------------------------------------------------------------
// dispatch

task automatic run_mesh_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_mesh_two_layers": test_mesh_two_layers();
    "top_mesh_ca": test_mesh_ca(1'b1);
    "top_mesh_plain": test_mesh_ca(1'b0);
    "top_mesh_border": test_mesh_border();
    "top_mesh_offpanel": test_mesh_offpanel();
    "top_mesh_wrap": test_mesh_wrap();
    "top_mesh_writeback": test_mesh_writeback();
    "top_mesh_rebind": test_mesh_rebind();
    "top_mesh_slverr": test_mesh_read_error(AXI_RESP_SLVERR);
    "top_mesh_decerr": test_mesh_read_error(AXI_RESP_DECERR);
    "top_mesh_rate": test_mesh_rate(1'b1);
    "top_mesh_rate_homography": test_mesh_rate(1'b0);
    "top_mesh_bytes_0deg": test_mesh_bytes(0);
    "top_mesh_bytes_10deg": test_mesh_bytes(10);
    default: found = 1'b0;
  endcase

  // every test that wrote a mesh saw its bursts
  if (found && mesh_lo.size() != 0) begin
    note($sformatf("%0d mesh bursts checked against the burst rules", mesh_bursts_checked));
    if (mesh_bursts_checked == 0) begin
      env.check_fail("no mesh burst was seen");
    end
  end
endtask
