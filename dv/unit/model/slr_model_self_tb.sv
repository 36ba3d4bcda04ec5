// Reference model self-test

module slr_model_self_tb;

  import slr_ref_types_pkg::*;
  import slr_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 10000;

  localparam longint unsigned TEX_BASE = 64'h1000;
  localparam longint unsigned FLAT_BASE = 64'h2000;
  localparam longint unsigned LUMA_BASE = 64'h3000;
  localparam longint unsigned CHROMA_BASE = 64'h3400;
  localparam longint unsigned MESH_BASE = 64'h4000;
  localparam longint unsigned BLEND_BASE = 64'h6000;
  localparam int TEX_PITCH = 64;
  localparam int unsigned BORDER = 32'hff10_2030;

  // identity with h8 one LSB below 1.0, which makes the reciprocal exact
  localparam int H_EXACT[9] = '{32'h0100_0000, 0, 0, 0, 32'h0100_0000, 0, 0, 0, 32'h00ff_ffff};
  localparam int H_UNIT[9] = '{32'h0100_0000, 0, 0, 0, 32'h0100_0000, 0, 0, 0, 32'h0100_0000};

  logic clk = 0;
  int cycles = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  // stop a run that hangs
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Frames are rendered by one process, so the model is compiled once rather than at every call.
  ref_eye_t job_cfg;
  bit job_writeback;
  int job_scale;
  int job_fmt;
  int job_ctx;
  int unsigned job_pix[];
  bit job_prot[];
  event job_start;
  event job_done;

  always begin
    @(job_start);
    if (job_writeback) render_writeback(job_cfg, job_scale, job_fmt, job_ctx, job_pix, job_prot);
    else render_eye(job_cfg, job_pix, job_prot);
    ->job_done;
  end

  task automatic render(input ref_eye_t cfg, output int unsigned pix[], output bit prot[]);
    job_cfg = cfg;
    job_writeback = 0;
    ->job_start;
    @(job_done);
    pix = job_pix;
    prot = job_prot;
  endtask

  task automatic writeback(input ref_eye_t cfg, input int scale, input int fmt, input int ctx,
                           output int unsigned words[], output bit prot[]);
    job_cfg = cfg;
    job_writeback = 1;
    job_scale = scale;
    job_fmt = fmt;
    job_ctx = ctx;
    ->job_start;
    @(job_done);
    words = job_pix;
    prot = job_prot;
  endtask

  task automatic check(string name, longint got, longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $display("  MISMATCH %s: got %0d (0x%0h), expected %0d (0x%0h)", name, got, got, expected,
               expected);
    end
  endtask

  task automatic check_pixel(string name, int unsigned got, int r, int g, int b);
    check({name, " R"}, longint'(got[9:0]), r);
    check({name, " G"}, longint'(got[19:10]), g);
    check({name, " B"}, longint'(got[29:20]), b);
  endtask

  // 8x8 RGBA8 test texture: R = 4i + 32j, G = 200 - 8i, B = 7j, A = 255
  function automatic int unsigned texel_word(int i, int j);
    return {8'd255, 8'(7 * j), 8'(200 - 8 * i), 8'(4 * i + 32 * j)};
  endfunction

  // expansion written out independently of the model
  function automatic int widen(int c);
    return c * 4 + c / 64;
  endfunction

  task automatic load_texture();
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) begin
        slr_tb_mem_pkg::write32(TEX_BASE + j * TEX_PITCH + i * 4, texel_word(i, j));
      end
    end
  endtask

  function automatic ref_layer_t texture_layer(int x0, int y0, int x1, int y1);
    ref_layer_t layer;
    layer = default_layer();
    layer.owner_valid = 1;
    layer.owner_ctx = 1;
    layer.enable = 1;
    layer.fmt = FMT_RGBA8;
    layer.base = TEX_BASE;
    layer.pitch = TEX_PITCH;
    layer.width = 8;
    layer.height = 8;
    layer.border = 0;
    layer.h = H_EXACT;
    layer.x0 = x0;
    layer.y0 = y0;
    layer.x1 = x1;
    layer.y1 = y1;
    return layer;
  endfunction

  initial begin
    ref_eye_t cfg;
    ref_eye_t base_cfg;
    int unsigned pix[];
    int unsigned ref_pix[];
    int unsigned words[];
    bit prot[];
    bit ref_prot[];
    int ref_wide[];
    int unsigned word;
    bit flag;
    bit border;
    int u;
    int v;

    slr_tb_mem_pkg::clear();
    load_texture();
    base_cfg = default_eye(8, 8);
    base_cfg.layer[0] = texture_layer(0, 0, 8, 8);
    @(posedge clk);

    // Identity with exact reciprocal: h8 = 2^24 - 1 gives W = 2^50 - 2^26, n = 49,
    // m = 2^24 - 1, r = floor((2^47 - 1) / m) = 2^23, so u = 4 Xt 2^23 >> 33 = 1024 x + 512
    // exactly and every pixel is its texel. Texel (3, 2) is R 76, G 176, B 14, which expand to
    // 305, 706 and 56. One tap of weight 2^20 gives f = 16 t and alpha 16368, so the background
    // does not show and the output (16 t + 8) >> 4 is t again.
    $display("identity homography gives the texture");
    sample_uv(base_cfg, 0, 7, 5, 0, border, u, v);
    check("identity u", u, 3 * 1024 + 512);
    check("identity v", v, 2 * 1024 + 512);
    check("identity border", border, 0);
    render(base_cfg, pix, prot);
    check_pixel("identity (3,2)", pix[2*8+3], 305, 706, 56);
    for (int p = 0; p < 64; p++) begin
      int unsigned texel;
      texel = texel_word(p % 8, p / 8);
      check_pixel($sformatf("identity (%0d,%0d)", p % 8, p / 8), pix[p], widen(texel[7:0]),
                  widen(texel[15:8]), widen(texel[23:16]));
      check("identity prot", prot[p], 0);
    end
    @(posedge clk);

    // Identity with h8 = 1.0: W = 2^50, n = 50, m = 2^23, r = 2^24 - 1 and Xt = (x + 0.5) 2^18,
    // so 4 Xt r = (x + 0.5) (2^44 - 2^20). Adding 2^33 before the shift by 34 rounds the short
    // fall of (x + 0.5) 2^-14 away, u = 1024 x + 512, and every pixel is its texel. Texel (0, 0)
    // is R 0, G 200, B 0, which expand to 0, 803 and 0.
    $display("identity with h8 = 1.0 rounds to the texel centre");
    cfg = base_cfg;
    cfg.layer[0].h = H_UNIT;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("unit u", u, 3 * 1024 + 512);
    check("unit v", v, 2 * 1024 + 512);
    render(cfg, pix, prot);
    check("unit (3,2) R", pix[2*8+3] & 32'h3ff, 305);
    check_pixel("unit (0,0)", pix[0], 0, 803, 0);
    @(posedge clk);

    // One step of u: h2 = 37 x 64 adds 37 2^24 to X and 37 2^8 to Xt, so u moves by exactly 37
    // steps of 1/1024 texel and fx = 37. R of (3, 2) blends 305 and 321 with weights 987 1024 and
    // 37 1024: f = (1024 (987 305 + 37 321) + 2^15) >> 16 = (320421888 + 32768) >> 16 = 4889.
    $display("u in steps of 1/1024 texel");
    cfg = base_cfg;
    cfg.layer[0].h[2] = 37 * 64;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("step u", u, 3 * 1024 + 512 + 37);
    check("step v", v, 2 * 1024 + 512);
    begin
      rgba_t color;
      color = filter_rgba(cfg.layer[0], border, u, v);
      check("step (3,2) R f", color[0], 4889);
      check("step (3,2) A f", color[3], 16368);
    end
    @(posedge clk);

    // Half-texel shift: h2 = 0.5 (0x8000) moves u to 1024 (x + 1), so fx = 512 and
    // f = (2^19 (a + b) + 2^15) >> 16 = 8 (a + b). At (3, 2) R is 8 (305 + 321) = 5008, and
    // (5008 + 8) >> 4 = 313. At (7, 2) the right tap is outside and reads border R 0x30 = 192 with
    // alpha 1023: f = 8 (369 + 192) = 4488, alpha 16368, and (4488 + 8) >> 4 = 281.
    $display("half-texel shift averages neighbours");
    cfg = base_cfg;
    cfg.layer[0].h[2] = 32'h0000_8000;
    cfg.layer[0].border = BORDER;
    render(cfg, pix, prot);
    check("half (3,2) R", pix[2*8+3] & 32'h3ff, 313);
    check("half (7,2) R", pix[2*8+7] & 32'h3ff, 281);
    @(posedge clk);

    // W threshold: W_THRESH = 0xfffffe and h8 = 0xfffffe put W exactly at W_THRESH << 26, which is
    // border. The border colour 0xff102030 expands to R 192, G 128, B 64, alpha 1023, and the
    // sample is s = 3072, 2048, 1024 with a = 16368, which comes out as the border colour.
    $display("W at the threshold is border");
    cfg = base_cfg;
    cfg.layer[0].border = BORDER;
    cfg.w_thresh = 32'h00ff_fffe;
    cfg.layer[0].h[8] = 32'h00ff_fffe;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("threshold border", border, 1);
    render(cfg, pix, prot);
    check_pixel("threshold (3,2)", pix[2*8+3], 192, 128, 64);

    // one LSB above the threshold is the exact identity again
    cfg.layer[0].h[8] = 32'h00ff_ffff;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("above threshold border", border, 0);
    check("above threshold u", u, 3 * 1024 + 512);

    // W below 2^16 is border even with a negative threshold
    cfg.w_thresh = -1;
    cfg.layer[0].h[8] = 0;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("zero W border", border, 1);
    cfg.layer[0].h[8] = -32'sh0100_0000;
    sample_uv(cfg, 0, 7, 5, 0, border, u, v);
    check("negative W border", border, 1);
    @(posedge clk);

    // RGB10A2 at a 40-bit address: R 100, G 200, B 300 and 2-bit alpha 1, which expands to 341,
    // give s = 1600, 3200, 4800 and a = 5456 over background blue, d = 16368. B: t = 10912 16368
    // = 178607616, q = (t + 8) >> 4 = 11162976, (11163488 + 10901) >> 10 = 10912, so
    // d = 4800 + 10912 = 15712 and B = (15712 + 8) >> 4 = 982. A slot without a valid owner, or
    // disabled, covers nothing.
    $display("RGB10A2 texel, owner and enable");
    for (int j = 0; j < 2; j++) begin
      for (int i = 0; i < 2; i++) begin
        slr_tb_mem_pkg::write32(64'h80_0000_5000 + j * TEX_PITCH + i * 4,
                                {2'b01, 10'd300, 10'd200, 10'd100});
      end
    end
    cfg = default_eye(16, 16);
    cfg.bg = pack_pixel(0, 0, 1023);
    cfg.layer[2] = texture_layer(0, 0, 2, 2);
    cfg.layer[2].fmt = FMT_RGB10A2;
    cfg.layer[2].base = 64'h80_0000_5000;
    cfg.layer[2].width = 2;
    cfg.layer[2].height = 2;
    render(cfg, pix, prot);
    check_pixel("rgb10a2 (1,1)", pix[1*16+1], 100, 200, 982);
    cfg.layer[2].owner_valid = 0;
    render(cfg, pix, prot);
    check_pixel("no owner (1,1)", pix[1*16+1], 0, 0, 1023);
    cfg.layer[2].owner_valid = 1;
    cfg.layer[2].enable = 0;
    render(cfg, pix, prot);
    check_pixel("disabled (1,1)", pix[1*16+1], 0, 0, 1023);
    @(posedge clk);

    // Saturation of u: h2 = 0x7fffffff adds almost 2^15 texels and u clamps to 2^25 - 1. With
    // h2 = 0x80000000, Xt = 2^17 - 2^33 and u = 2^9 - 2^25 = -33553920, still in range.
    $display("u saturation");
    cfg = base_cfg;
    cfg.layer[0].h[2] = 32'h7fff_ffff;
    sample_uv(cfg, 0, 1, 1, 0, border, u, v);
    check("u saturated", u, 33554431);
    cfg.layer[0].h[2] = 32'h8000_0000;
    sample_uv(cfg, 0, 1, 1, 0, border, u, v);
    check("u negative", u, -33553920);
    @(posedge clk);

    // Small W takes the left-shift branch: h0 = 128, h6 = -129024, h8 = 1 give, at x = 0
    // (px = 2048), X = (128 2048) >> 2 = 2^16 and W = 2^26 - 66060288 = 2^20, so n = 20,
    // m = W << 3 = 2^23, r = 2^24 - 1, Xt = 1 and u = (4 (2^24 - 1) + 2^3) >> 4 = 4194304.
    $display("small W below 2^23");
    cfg = base_cfg;
    cfg.w_thresh = -1;
    cfg.layer[0].h = '{128, 0, 0, 0, 0, 0, -129024, 0, 1};
    sample_uv(cfg, 0, 1, 1, 0, border, u, v);
    check("small W border", border, 0);
    check("small W u", u, 4194304);
    @(posedge clk);

    // Protected layer with colour but no alpha: texel R 4 (16), A 0 gives s = 256, a = 0 over
    // background 300 (d = 4800). t = 16368 4800 = 78566400, q = 4910400,
    // (4910912 + 4795) >> 10 = 4800, so d = 5056 and R = (5056 + 8) >> 4 = 316. The other
    // channels keep d = 4800 and give 300. Any non-zero colour marks the pixel.
    $display("protected zero-alpha colour is protected");
    for (int j = 0; j < 2; j++) begin
      for (int i = 0; i < 2; i++) begin
        slr_tb_mem_pkg::write32(FLAT_BASE + j * TEX_PITCH + i * 4, 32'h0000_0004);
      end
    end
    cfg = default_eye(16, 16);
    cfg.bg = pack_pixel(300, 300, 300);
    cfg.layer[1] = texture_layer(0, 0, 2, 2);
    cfg.layer[1].base = FLAT_BASE;
    cfg.layer[1].width = 2;
    cfg.layer[1].height = 2;
    cfg.layer[1].protect = 1;
    render(cfg, pix, prot);
    check_pixel("protected (1,1)", pix[1*16+1], 316, 300, 300);
    check("protected (1,1) flag", prot[1*16+1], 1);
    check_pixel("uncovered (2,2)", pix[2*16+2], 300, 300, 300);
    check("uncovered (2,2) flag", prot[2*16+2], 0);

    // an all-zero texel gives nothing, so the pixel is not protected
    slr_tb_mem_pkg::write32(FLAT_BASE, 32'h0);
    render(cfg, pix, prot);
    check_pixel("zero texel (0,0)", pix[0], 300, 300, 300);
    check("zero texel (0,0) flag", prot[0], 0);
    check("zero texel (1,1) flag", prot[1*16+1], 1);

    // the same colour without PROTECT is not marked
    cfg.layer[1].protect = 0;
    render(cfg, pix, prot);
    check("unprotected (1,1) flag", prot[1*16+1], 0);
    @(posedge clk);

    // Sharpen on a hand frame with R = 10 x + 100 y, given to the stage as d = 16 R + 5, so every
    // R carries 5/16 LSB of fraction. Kernel of ones, shift 3, at the corner (0, 0): the
    // replicated window holds R = 0 four times, 10 twice, 100 twice and 110 once, 330 in all, so
    // S = 16 330 + 9 5 = 5325 and (5325 + 2^6) >> 7 = 42. Rounded 10-bit inputs would give
    // (330 + 4) >> 3 = 41. G is a flat 500 without fraction, (16 4500 + 64) >> 7 = 563.
    // The cross kernel 5, -1 gives 16 (550 - 440) + 5 = 1765 at (1, 1), (1765 + 8) >> 4 = 110, and
    // a negative S, clamped to 0, at (0, 0). A protected pixel at (2, 2) marks its 3x3
    // neighbourhood.
    $display("sharpen identity, hand kernels and protected window");
    cfg = default_eye(4, 4);
    ref_pix = new[16];
    ref_prot = new[16];
    ref_wide = new[48];
    for (int p = 0; p < 16; p++) begin
      ref_pix[p] = pack_pixel(10 * (p % 4) + 100 * (p / 4), 500, 7);
      ref_prot[p] = (p == 2 * 4 + 2);
      ref_wide[3*p] = 16 * (10 * (p % 4) + 100 * (p / 4)) + 5;
      ref_wide[3*p+1] = 16 * 500;
      ref_wide[3*p+2] = 16 * 7 + 7;
    end
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    for (int p = 0; p < 16; p++) check("disabled pass", pix[p], ref_pix[p]);
    cfg.sharp_en = 1;
    cfg.sharp_k = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
    cfg.sharp_shift = 0;
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    for (int p = 0; p < 16; p++) check("identity kernel", pix[p], ref_pix[p]);
    cfg.sharp_k = '{0, 0, 0, 0, 16, 0, 0, 0, 0};
    cfg.sharp_shift = 4;
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    for (int p = 0; p < 16; p++) check("identity kernel 16 >> 4", pix[p], ref_pix[p]);

    // B is d = 119 (7 7/16), which passes as 7. A centre gain of 127 keeps the fraction:
    // (127 119 + 8) >> 4 = 945, where the rounded pixel would give 127 7 = 889.
    cfg.sharp_k = '{0, 0, 0, 0, 127, 0, 0, 0, 0};
    cfg.sharp_shift = 0;
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    check("k11 127 (0,0) B", (pix[0] >> 20) & 32'h3ff, 945);
    cfg.sharp_k = '{1, 1, 1, 1, 1, 1, 1, 1, 1};
    cfg.sharp_shift = 3;
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    check("ones (0,0) R", pix[0] & 32'h3ff, 42);
    check("ones (0,0) G", (pix[0] >> 10) & 32'h3ff, 563);
    check("ones (0,0) prot", prot[0], 0);
    check("ones (1,1) prot", prot[1*4+1], 1);
    check("ones (3,3) prot", prot[3*4+3], 1);
    check("ones (3,0) prot", prot[3], 0);
    cfg.sharp_k = '{0, -1, 0, -1, 5, -1, 0, -1, 0};
    cfg.sharp_shift = 0;
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    check("cross (1,1) R", pix[1*4+1] & 32'h3ff, 110);
    check("cross (0,0) R", pix[0] & 32'h3ff, 0);
    check("cross (1,1) G", (pix[1*4+1] >> 10) & 32'h3ff, 500);

    // single taps: k01 reads the pixel above, (1, 2) gets (1, 1) = 110; k12 reads the pixel to the
    // right, (1, 2) gets (2, 2) = 220 and (3, 2) its replicated self, 230
    cfg.sharp_k = '{0, 1, 0, 0, 0, 0, 0, 0, 0};
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    check("above (1,2) R", pix[2*4+1] & 32'h3ff, 110);
    cfg.sharp_k = '{0, 0, 0, 0, 0, 1, 0, 0, 0};
    sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
    check("right (1,2) R", pix[2*4+1] & 32'h3ff, 220);
    check("right (3,2) R", pix[2*4+3] & 32'h3ff, 230);

    // skipped row pairs: with rows 2 and 3 skipped, k21 at (1, 1) reads its own 110 in place of
    // (1, 2) = 210, and the window of (1, 1) no longer holds the protected (2, 2). With rows 0 and
    // 1 skipped, k01 at (1, 2) reads its own 210 in place of (1, 1) = 110.
    begin
      bit skip_low[] = new[4];
      bit skip_high[] = new[4];
      skip_low = '{0, 0, 1, 1};
      skip_high = '{1, 1, 0, 0};
      cfg.sharp_k = '{0, 0, 0, 0, 0, 0, 0, 1, 0};
      sharpen_frame_skip(cfg, ref_wide, ref_prot, skip_low, pix, prot);
      check("below, rows 2 and 3 skipped, (1,1) R", pix[1*4+1] & 32'h3ff, 110);
      sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
      check("below (1,1) R", pix[1*4+1] & 32'h3ff, 210);
      cfg.sharp_k = '{0, 1, 0, 0, 0, 0, 0, 0, 0};
      sharpen_frame_skip(cfg, ref_wide, ref_prot, skip_high, pix, prot);
      check("above, rows 0 and 1 skipped, (1,2) R", pix[2*4+1] & 32'h3ff, 210);
      cfg.sharp_k = '{1, 1, 1, 1, 1, 1, 1, 1, 1};
      cfg.sharp_shift = 3;
      sharpen_frame_skip(cfg, ref_wide, ref_prot, skip_low, pix, prot);
      check("ones, rows 2 and 3 skipped, (1,1) prot", prot[1*4+1], 0);
      sharpen_frame(cfg, ref_wide, ref_prot, pix, prot);
      check("ones (1,1) prot again", prot[1*4+1], 1);
    end
    @(posedge clk);

    // YUV with a limited-range matrix (1192, 0, 1634 / 1192, -401, -833 / 1192, 2066, 0),
    // offsets 64 and 512, on a 5x2 luma plane of 500 and a 3x1 chroma plane with Cb 500, 540, 580
    // and Cr 512. At pixel (4, 0), u = 4608 and v = 512. Luma is flat, Y = 16 500 = 8000,
    // Y - 16 64 = 6976 and 1192 6976 = 8315392. Centred chroma: uc = 2304, i0 = 1, fx = 768, and
    // vc = 256 puts both rows on row 0, so Cb = (1024 (256 540 + 768 580) + 2^15) >> 16 = 9120.
    // Cb - 16 512 = 928 and Cr - 16 512 = 0, so R = (8315392 + 8192) >> 14 = 508,
    // G = (8315392 - 401 928 + 8192) >> 14 = 485 and B = (8315392 + 2066 928 + 8192) >> 14 = 625.
    // Co-sited chroma: uc = 2560, i0 = 2, fx = 0, Cb = 16 580 = 9280, Cb - 8192 = 1088,
    // G = (8315392 - 401 1088 + 8192) >> 14 = 481, B = (8315392 + 2066 1088 + 8192) >> 14 = 645.
    // The layer is opaque (a = 16368) over black, so each output is k. Pixel (5, 0) has
    // u = 5632 > 1024 5 and gives the border colour.
    $display("YUV matrix, siting, clamp and range");
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j < 2; j++) begin
        slr_tb_mem_pkg::write16(LUMA_BASE + j * TEX_PITCH + i * 2, 16'(500 << 6));
      end
    end
    for (int i = 0; i < 3; i++) begin
      slr_tb_mem_pkg::write32(CHROMA_BASE + i * 4, {10'd512, 6'd0, 10'(500 + 40 * i), 6'd0});
    end
    cfg = default_eye(16, 16);
    cfg.yuv_m = '{1192, 0, 1634, 1192, -401, -833, 1192, 2066, 0};
    cfg.yuv_y_offset = 64;
    cfg.yuv_c_offset = 512;
    cfg.layer[0] = texture_layer(0, 0, 16, 16);
    cfg.layer[0].fmt = FMT_YUV420;
    cfg.layer[0].base = LUMA_BASE;
    cfg.layer[0].chroma_base = CHROMA_BASE;
    cfg.layer[0].width = 5;
    cfg.layer[0].height = 2;
    cfg.layer[0].border = BORDER;
    render(cfg, pix, prot);
    check_pixel("yuv centred (4,0)", pix[4], 508, 485, 625);
    check_pixel("yuv outside (5,0)", pix[5], 192, 128, 64);
    check_pixel("yuv outside (0,2)", pix[2*16], 192, 128, 64);
    cfg.site_x = 1;
    render(cfg, pix, prot);
    check_pixel("yuv co-sited (4,0)", pix[4], 508, 481, 645);

    // The range test is inclusive: h2 = -0.5 puts pixel (5, 0) at u = 5120 = 1024 5, which is
    // filtered with both luma taps clamped to column 4. Its centred chroma point uc = 2560 lands
    // on column 2 (Cb 580) as in the co-sited case. Pixel (6, 0) at u = 6144 is border.
    cfg.site_x = 0;
    cfg.layer[0].h[2] = -32'sh0000_8000;
    render(cfg, pix, prot);
    check_pixel("yuv right edge (5,0)", pix[5], 508, 481, 645);
    check_pixel("yuv past edge (6,0)", pix[6], 192, 128, 64);
    cfg.layer[0].h[2] = 0;

    // Chroma fraction bits reach the matrix: with Cb 543 in column 1, centred
    // Cb = (1024 (256 543 + 768 580) + 2^15) >> 16 = 9132 (570.75), Cb - 8192 = 940,
    // G = (8315392 - 401 940 + 8192) >> 14 = 485 and B = (8315392 + 2066 940 + 8192) >> 14 = 626.
    // Cb rounded to 571 first would give 484 and 627.
    slr_tb_mem_pkg::write32(CHROMA_BASE + 4, {10'd512, 6'd0, 10'd543, 6'd0});
    cfg.site_x = 0;
    render(cfg, pix, prot);
    check_pixel("yuv chroma fraction (4,0)", pix[4], 508, 485, 626);
    cfg.site_x = 1;

    // A flat 601 pixel: Y 500, Cb 600, Cr 400 gives Cb - 8192 = 1408 and Cr - 8192 = -1792, so
    // R = (8315392 - 1634 1792 + 8192) >> 14 = 329, G = (8315392 - 401 1408 + 833 1792 + 8192)
    // >> 14 = 564 and B = (8315392 + 2066 1408 + 8192) >> 14 = 685.
    for (int i = 0; i < 3; i++) begin
      slr_tb_mem_pkg::write32(CHROMA_BASE + i * 4, {10'd400, 6'd0, 10'd600, 6'd0});
    end
    render(cfg, pix, prot);
    check_pixel("yuv flat (2,1)", pix[1*16+2], 329, 564, 685);
    @(posedge clk);

    // Fill of a halted owner: 0x80402010 expands to R 64, G 128, B 257, A 514, so s = 1024, 2048,
    // 4112 and a = 8224. Over background (1000, 500, 0), d = 16000, 8000, 0 and 16368 - a = 8144.
    // R: t = 130304000, q = 8144000, (8144512 + 7953) >> 10 = 7961, d = 8985, and
    // (8985 + 8) >> 4 = 562. G: t = 65152000, q = 4072000, (4072512 + 3977) >> 10 = 3980,
    // d = 6028, so 377. B: d = 4112 gives 257.
    $display("halted context shows its fill colour");
    cfg = base_cfg;
    cfg.bg = pack_pixel(1000, 500, 0);
    cfg.ctx_halted[1] = 1;
    cfg.ctx_fill[1] = 32'h8040_2010;
    render(cfg, pix, prot);
    check_pixel("fill (3,2)", pix[2*8+3], 562, 377, 257);
    check_pixel("fill (7,7)", pix[7*8+7], 562, 377, 257);
    @(posedge clk);

    // Mesh vertices at (16 i, 16 j) give p = (2^9 (32 i + ax) 2^16) >> 14 = 2048 tx, the
    // homography-only position. Moving R.x by one pixel makes red read texel x + 1, so red at
    // (3, 2) is texel (4, 2) R 80, which expands to 321.
    $display("mesh positions");
    for (int j = 0; j <= 1; j++) begin
      for (int i = 0; i <= 1; i++) begin
        for (int c = 0; c < 3; c++) begin
          longint unsigned vertex;
          vertex = MESH_BASE + (j * 2 + i) * 32;
          slr_tb_mem_pkg::write32(vertex + 8 * c, (16 * i + (c == 0 ? 1 : 0)) << 16);
          slr_tb_mem_pkg::write32(vertex + 8 * c + 4, (16 * j) << 16);
        end
      end
    end
    cfg = default_eye(16, 16);
    cfg.layer[0] = texture_layer(0, 0, 16, 16);
    cfg.layer[0].mesh_mode = 1;
    cfg.layer[0].mesh_base = MESH_BASE;
    begin
      int px;
      int py;
      sample_position(cfg, 0, 7, 5, 0, px, py);
      check("mesh red x", px, 7 * 2048 + 4096);
      check("mesh red y", py, 5 * 2048);
      sample_position(cfg, 0, 31, 31, 1, px, py);
      check("mesh green x", px, 31 * 2048);
      check("mesh green y", py, 31 * 2048);
    end
    render(cfg, pix, prot);
    check_pixel("mesh (3,2)", pix[2*16+3], 321, 706, 56);

    // Moving R.x one pixel left makes vertex (0, j) negative: at tx = 1, p = 2048 - 4096 = -2048,
    // so red of pixel (0, 0) samples u = -512 and puts the whole weight on the outside tap
    // i = -1, which reads border R 192.
    for (int j = 0; j <= 1; j++) begin
      for (int i = 0; i <= 1; i++) begin
        slr_tb_mem_pkg::write32(MESH_BASE + (j * 2 + i) * 32, (16 * i - 1) << 16);
      end
    end
    cfg.layer[0].border = BORDER;
    begin
      int px;
      int py;
      sample_position(cfg, 0, 1, 1, 0, px, py);
      check("mesh negative x", px, -2048);
    end
    render(cfg, pix, prot);
    check("mesh negative (0,0) R", pix[0] & 32'h3ff, 192);
    @(posedge clk);

    // Two layers: opaque texture under a constant premultiplied RGBA8 0x80000040 (R 257, A 514,
    // so s = 4112 and a = 8224) limited to x 2..5, y 1..3. At (3, 2), d = 16 305 = 4880:
    // t = 8144 4880 = 39742720, q = 2483920, (2484432 + 2426) >> 10 = 2428, d = 6540 and
    // R = (6540 + 8) >> 4 = 409. (1, 2) is outside the top layer and keeps its texel R 68, which
    // expands to 273. An empty rectangle covers nothing.
    // The over step lands within one step (1/16 LSB) of (16368 - a) d / 16368 rounded to the
    // nearest, ties up, which (2t + 16368) / 32736 gives independently. For a = 32, d = 12272:
    // t = 16336 12272 = 200475392, q = 12529712, (12530224 + 12236) >> 10 = 12248, and
    // t / 16368 = 12248.008. For a = 16, d = 15856 it lands one step low: t = 16352 15856
    // = 259277312, q = 16204832, (16205344 + 15825) >> 10 = 15840, and t / 16368 = 15840.5005.
    // A full colour over a full background saturates at 16368.
    $display("over step against exact rounding");
    check("over a 32 d 12272", over(0, 32, 12272), 12248);
    check("over a 16 d 15856", over(0, 16, 15856), 15840);
    check("over saturated", over(16368, 0, 16368), 16368);
    begin
      int beyond_one;
      int off_by_one;
      beyond_one = 0;
      off_by_one = 0;
      for (int a = 0; a <= 16368; a++) begin
        for (int d = 0; d <= 16368; d++) begin
          longint t;
          int expected;
          int got;
          t = longint'(16368 - a) * longint'(d);
          expected = 80 + int'((2 * t + 16368) / 32736);
          if (expected > 16368) expected = 16368;
          got = over(80, a, d);
          if (got != expected) off_by_one++;
          if (got > expected + 1 || got < expected - 1) beyond_one++;
        end
        if (a % 4096 == 0) $display("  over sweep at a = %0d", a);
      end
      $display("  over sweep: %0d of %0d pairs differ from exact rounding", off_by_one,
               16369 * 16369);
      check("over sweep beyond one step", beyond_one, 0);
    end
    @(posedge clk);

    $display("two layers with partial alpha");
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) begin
        slr_tb_mem_pkg::write32(FLAT_BASE + j * TEX_PITCH + i * 4, 32'h8000_0040);
      end
    end
    cfg = base_cfg;
    cfg.layer[3] = texture_layer(2, 1, 6, 4);
    cfg.layer[3].base = FLAT_BASE;
    render(cfg, pix, prot);
    check("over (3,2) R", pix[2*8+3] & 32'h3ff, 409);
    check("over (1,2) R", pix[2*8+1] & 32'h3ff, 273);
    check("over (6,2) R", pix[2*8+6] & 32'h3ff, widen(4 * 6 + 64));
    cfg.layer[3].x1 = 2;
    render(cfg, pix, prot);
    check("empty rect (3,2) R", pix[2*8+3] & 32'h3ff, 305);
    @(posedge clk);

    // Fraction bits of a filtered colour reach the over step. A 2x1 layer of 0x8000ff3f and
    // 0x8100ff40 (R 252, 257, G 1023, 1023, A 514, 518) shifted by half a texel samples pixel
    // (0, 0) at fx = 512: R f = 8 (252 + 257) = 4072 and a = 8 (514 + 518) = 8256. Over
    // background R 42 (d = 672): t = 8112 672 = 5451264, q = 340704, (341216 + 333) >> 10 = 333,
    // d = 4405 and R = (4405 + 8) >> 4 = 275. Rounding f and a to 10 bits first would give 276.
    // G f = 16368 over background G 1023 saturates at 16368 and gives 1023.
    $display("fraction bits through the over step");
    slr_tb_mem_pkg::write32(BLEND_BASE, 32'h8000_ff3f);
    slr_tb_mem_pkg::write32(BLEND_BASE + 4, 32'h8100_ff40);
    cfg = base_cfg;
    cfg.bg = pack_pixel(42, 1023, 0);
    cfg.layer[0].base = BLEND_BASE;
    cfg.layer[0].width = 2;
    cfg.layer[0].height = 1;
    cfg.layer[0].h[2] = 32'h0000_8000;
    cfg.layer[0].x1 = 1;
    cfg.layer[0].y1 = 1;
    render(cfg, pix, prot);
    check_pixel("blend fraction (0,0)", pix[0], 275, 1023, 0);
    @(posedge clk);

    // Writeback at 1/2: destination (1, 1) samples panel point (3.0, 3.0), u = v = 3072, so
    // fx = fy = 512 and the four texels (2..3, 2..3) have weight 2^18 each. R: f = (2^18 (289
    // + 305 + 417 + 433) + 2^15) >> 16 = 5776 and (5776 + 8) >> 4 = 361. G: f = 4 (2 738
    // + 2 706) = 11552 gives 722. B: f = 4 (2 56 + 2 84) = 1120 gives 70. RGBA8 keeps the top
    // 8 bits: 0xff11b45a.
    $display("writeback at scale 1/2");
    writeback(base_cfg, 1, FMT_RGBA8, 1, words, prot);
    check("writeback size", words.size(), 16);
    check("writeback rgba8 (1,1)", words[1*4+1], 32'hff11_b45a);
    writeback(base_cfg, 1, FMT_RGB10A2, 1, words, prot);
    check("writeback rgb10a2 (1,1)", words[1*4+1], {2'b11, 10'd70, 10'd722, 10'd361});

    // a non-secure job skips a protected layer and writes its pixels black
    cfg = base_cfg;
    cfg.layer[0].protect = 1;
    writeback(cfg, 1, FMT_RGBA8, 1, words, prot);
    check("writeback blanked (1,1)", words[1*4+1], 32'hff00_0000);
    check("writeback blanked flag", prot[1*4+1], 1);
    cfg.ctx_secure[1] = 1;
    writeback(cfg, 1, FMT_RGBA8, 1, words, prot);
    check("writeback secure (1,1)", words[1*4+1], 32'hff11_b45a);
    check("writeback secure flag", prot[1*4+1], 1);
    @(posedge clk);

    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
