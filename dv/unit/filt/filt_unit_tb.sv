// Filter and composite unit test

module filt_unit_tb;

  import slr_pkg::*;

  localparam int NUM_EPOCHS = 8;
  localparam int GROUPS_PER_EPOCH = 300;
  localparam int ROUND_QUADS = 48;
  localparam int RATE_GROUPS = 200;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                     clk;
  logic                     rst_n;
  glb_cfg_t                 glb;
  bind_set_t                binds;
  ctx_cfg_t  [ NUM_CTX-1:0] ctx_cfg;
  logic                     in_valid;
  logic                     in_ready;
  tex_out_t                 in_data;
  logic      [NUM_EYES-1:0] rt_valid;
  logic      [NUM_EYES-1:0] rt_ready;
  rt_quad_t                 rt_quad;
  logic                     be_valid;
  logic                     be_ready;
  be_quad_t                 be_quad;
  logic                     retire_valid;
  slot_t                    retire;

  slr_filt u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_glb         (glb),
      .i_bind        (binds),
      .i_ctx_cfg     (ctx_cfg),
      .i_in_valid    (in_valid),
      .o_in_ready    (in_ready),
      .i_in          (in_data),
      .o_rt_valid    (rt_valid),
      .i_rt_ready    (rt_ready),
      .o_rt          (rt_quad),
      .o_be_valid    (be_valid),
      .i_be_ready    (be_ready),
      .o_be          (be_quad),
      .o_retire_valid(retire_valid),
      .o_retire      (retire)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // one expected output quad
  typedef struct {
    bit       be;
    bit       eye;
    rt_quad_t rt;
    be_quad_t bq;
  } expect_t;

  expect_t        rt_expected_q     [$];
  expect_t        be_expected_q     [$];
  tex_out_t       slot_q            [$];
  tex_out_t       gen_slots         [$];
  expect_t        model_quads       [$];
  int             quads_made;
  int             groups_made;
  int             epoch_slots;
  int             epoch_bound;
  int             epoch_taken;
  int             expected_quads;
  int             epoch_ideal;
  logic     [2:0] force_live;
  int             force_mode;
  int             slots_sent;
  int             retired;
  int             checked;
  int             dropped;
  int             errors;
  int             cycles;
  int             in_rate;
  bit             measuring;
  int             out_first;
  int             out_last;
  int             out_count;
  int             refused;
  int             rt_rate;
  int             be_rate;
  bit             driving;
  bit             release_pending;
  int             zero_alpha_layers;
  int             force_stream;
  int             split_planes;

  // corners reached
  int             n_w0;
  int             n_w_max;
  int             n_outside;
  int             n_border;
  int             n_fill;
  int             n_fill_owner;
  int             n_bg;
  int             n_layers          [5];
  int             n_partial;
  int             n_prot_zero_alpha;
  int             n_be_prot;
  int             n_be_prot_only;
  int             n_outside_image;
  int             n_yuv;
  int             n_yuv_border;
  int             n_rgb10;
  int             n_rgba8;
  int             n_rt              [2];
  int             n_be;
  int             n_stall_rt;
  int             n_stall_be;
  int             n_sat_yuv;
  int             n_color_max;
  int             n_alpha_max;
  int             n_blend_sat;
  int             n_round_half;
  int             n_white;
  int             n_q_round;
  int             n_q_round_out;
  int             n_round_quads;
  int             n_prot_faint;
  int             n_group_slots;
  int             n_quad_slots;
  int             n_mixed;
  int             n_cut1;
  int             n_cut2;
  int             n_yuv_group;
  int             n_yuv_mesh;
  int             n_split_luma;
  int             n_split_chroma;

  // Quiet stops the model's corner counts while candidate quads are searched.
  // The model sets q_decided when the +8 in q changed an over step, and q_hit
  // when such a step shows at the output of its quad.
  bit             quiet;
  bit             q_decided;
  bit             q_hit;

  // 10-bit colour from an RGBA8 word, index 0 R to 3 A
  function automatic void expand_word(input logic [31:0] word, output int c[4]);
    for (int k = 0; k < 4; k++) begin
      int v;
      v = int'(word[8*k+:8]);
      c[k] = v * 4 + v / 64;
    end
  endfunction

  // component of a texel: chan 0 to 2 colour, 3 alpha
  function automatic int texel_comp(input fmt_e fmt, input logic [31:0] t, input int chan);
    int v;
    case (fmt)
      FMT_RGB10A2: begin
        if (chan < 3) return int'(t[10*chan+:10]);
        v = int'(t[31:30]);
        return v * 341;
      end
      default: begin
        v = int'(t[8*chan+:8]);
        return v * 4 + v / 64;
      end
    endcase
  endfunction

  // filtered component with four fraction bits, 0 to 16368
  function automatic int bilinear(input int t[4], input int fx, input int fy);
    longint acc;
    longint wx;
    longint wy;
    wx = longint'(fx);
    wy = longint'(fy);
    acc = (1024 - wx) * (1024 - wy) * t[0] + wx * (1024 - wy) * t[1] + (1024 - wx) * wy * t[2]
        + wx * wy * t[3] + 32768;
    return int'(acc / 65536);
  endfunction

  function automatic int sat10(input longint v);
    if (v < 0) return 0;
    if (v > 1023) return 1023;
    return int'(v);
  endfunction

  function automatic int floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return int'(q);
  endfunction

  // one over step with four fraction bits
  function automatic int blend(input int src, input int alpha, input int dst);
    longint t;
    longint q;
    longint r;
    longint q_trunc;
    longint r_trunc;
    t = (64'sd16368 - longint'(alpha)) * longint'(dst);
    q = (t + 8) / 16;
    r = longint'(src) + ((q + 512 + ((q + 512) / 1024)) / 1024);
    if (r > 16368 && !quiet) n_blend_sat++;
    if (r > 16368) r = 16368;
    // flag a step that a plain t >> 4 would have ended differently
    q_trunc = t / 16;
    r_trunc = longint'(src) + ((q_trunc + 512 + ((q_trunc + 512) / 1024)) / 1024);
    if (r_trunc > 16368) r_trunc = 16368;
    q_decided = (r != r_trunc);
    return int'(r);
  endfunction

  // output component from a composited one
  function automatic int out10(input int d);
    int r;
    if (d % 16 == 8 && !quiet) n_round_half++;
    r = (d + 8) / 16;
    return (r > 1023) ? 1023 : r;
  endfunction

  // a released slot completes as fill
  function automatic bit slot_fill(input slot_t slot);
    return slot.fill || slot.released;
  endfunction

  // filtered component of one sample of a slot: 0 to 2 colour, 3 alpha, and
  // for YUV luma or Cb in 0 and Cr in 3
  function automatic int sample_value(input tex_out_t slot, input int s, input int comp);
    bind_t b;
    int    subst[4];
    int    taps[4];
    int    f;
    b = binds[slot.slot.eye][slot.slot.bind_bank][slot.slot.layer];
    if (slot_fill(slot.slot)) expand_word(ctx_cfg[slot.slot.owner].fill, subst);
    else expand_word(b.border, subst);
    // fill and border samples take the colour itself, shifted up
    if (slot_fill(slot.slot) || slot.info[s].border) return 16 * subst[comp];
    for (int k = 0; k < 4; k++) begin
      logic [31:0] t;
      t = slot.texel[4*s+k];
      if (slot.info[s].outside[k]) begin
        taps[k] = subst[comp];
      end else if (b.fmt == FMT_YUV420) begin
        taps[k] = (comp == 0) ? int'(t[15:6]) : int'(t[31:22]);
      end else begin
        taps[k] = texel_comp(b.fmt, t, comp);
      end
    end
    f = bilinear(taps, int'(slot.info[s].fx), int'(slot.info[s].fy));
    if (f == 16368 && comp < 3 && !quiet) n_color_max++;
    if (f == 16368 && comp == 3 && !quiet) n_alpha_max++;
    return f;
  endfunction

  // Sample of channel c of group pixel j. A group slot samples pixel j at
  // sample j, a quad slot pixel p of its quad at sample 3p + c.
  function automatic int sample_of(input slot_t slot, input int j, input int c);
    return slot.group ? j : 3 * (j % 4) + c;
  endfunction

  // queue an expected quad on its own stream
  function automatic void push_expected(input expect_t e);
    if (e.be) be_expected_q.push_back(e);
    else rt_expected_q.push_back(e);
  endfunction

  function automatic int expected_count();
    return rt_expected_q.size() + be_expected_q.size();
  endfunction

  // Composite a whole group from its slots into model_quads, one entry per
  // live quad, left to right.
  function automatic void model_group(input tex_out_t slots[$]);
    int    dst        [36];
    bit    prot       [12];
    bit    prot_rule  [12];
    int    luma       [12];
    bit    luma_border[12];
    bit    decided    [36];
    bit    luma_fill;
    slot_t head;
    int    first_live;
    int    last_live;
    head  = slots[0].slot;
    q_hit = 0;
    model_quads.delete();
    for (int i = 0; i < 36; i++) begin
      decided[i] = 0;
      dst[i] = 16 * int'(glb.bg_color[head.eye][10*(i%3)+:10]);
    end
    luma_fill = 0;
    for (int j = 0; j < 12; j++) begin
      prot[j] = 0;
      prot_rule[j] = 0;
      luma[j] = 0;
      luma_border[j] = 0;
    end
    foreach (slots[i]) begin
      tex_out_t sl;
      bind_t    b;
      bit       yuv;
      bit       be_rule;
      sl = slots[i];
      if (sl.slot.bg) continue;
      b = binds[sl.slot.eye][sl.slot.bind_bank][sl.slot.layer];
      yuv = (b.fmt == FMT_YUV420);
      be_rule = sl.slot.be && b.protect && !ctx_cfg[sl.slot.ctx].secure;
      for (int j = 0; j < 12; j++) if (be_rule && sl.slot.mask[j]) prot[j] = 1;
      if (yuv && !sl.slot.plane) begin
        luma_fill = slot_fill(sl.slot);
        if (!luma_fill) begin
          for (int s = 0; s < 12; s++) begin
            luma[s] = sample_value(sl, s, 0);
            luma_border[s] = sl.info[s].border;
          end
        end
        continue;
      end
      // a YUV layer shows the fill colour when either of its slots is fill
      if (yuv && luma_fill) sl.slot.fill = 1;
      for (int j = 0; j < 12; j++) begin
        bit nonzero;
        bit alpha_zero;
        bit faint;
        if (!sl.slot.mask[j]) continue;
        nonzero = 0;
        alpha_zero = 1;
        faint = 1;
        for (int c = 0; c < 3; c++) begin
          int s;
          int col;
          int alp;
          s = sample_of(sl.slot, j, c);
          if (yuv && !slot_fill(sl.slot)) begin
            int bc[4];
            expand_word(b.border, bc);
            if (sl.info[s].border || luma_border[s]) begin
              col = 16 * bc[c];
              alp = 16 * bc[3];
            end else begin
              longint y;
              longint cb;
              longint cr;
              longint acc;
              int     k;
              y = longint'(luma[s]) - 16 * longint'(glb.yuv.y_offset);
              cb = longint'(sample_value(sl, s, 0)) - 16 * longint'(glb.yuv.c_offset);
              cr = longint'(sample_value(sl, s, 3)) - 16 * longint'(glb.yuv.c_offset);
              acc = longint'($signed(glb.yuv.coef[3*c])) * y + longint'($signed(glb.yuv.coef[3*c+1])
                  ) * cb + longint'($signed(glb.yuv.coef[3*c+2])) * cr + 8192;
              k = floor_div(acc, 16384);
              if ((k > 1023 || k < 0) && !quiet) n_sat_yuv++;
              col = 16 * sat10(longint'(k));
              alp = 16368;
            end
          end else begin
            col = sample_value(sl, s, c);
            alp = sample_value(sl, s, 3);
          end
          if (col != 0 || alp != 0) nonzero = 1;
          if (alp != 0) alpha_zero = 0;
          if (col >= 16 || alp >= 16) faint = 0;
          dst[3*j+c] = blend(col, alp, dst[3*j+c]);
          decided[3*j+c] = q_decided;
          if (q_decided && !quiet) n_q_round++;
        end
        if (b.protect && nonzero) begin
          prot[j] = 1;
          prot_rule[j] = 1;
          if (alpha_zero && !quiet) n_prot_zero_alpha++;
          if (faint && !quiet) n_prot_faint++;
        end
      end
    end

    // only live quads leave the filter
    first_live = -1;
    last_live  = -1;
    for (int q = 0; q < 3; q++) begin
      if (!head.live_quads[q]) continue;
      if (first_live < 0) first_live = q;
      last_live = q;
    end
    for (int q = 0; q < 3; q++) begin
      expect_t e;
      if (!head.live_quads[q]) continue;
      for (int p = 0; p < 4; p++) begin
        int j;
        j = 4 * q + p;
        if (prot[j] && !prot_rule[j] && !quiet) n_be_prot_only++;
        for (int c = 0; c < 3; c++) begin
          if (decided[3*j+c] && dst[3*j+c] % 16 == 8) begin
            q_hit = 1;
            if (!quiet) n_q_round_out++;
          end
        end
      end
      e.be = head.be;
      e.eye = head.eye;
      e.rt.x = head.x + COORD_W'(2 * q);
      e.rt.y = head.y;
      e.rt.sof = head.sof && (q == first_live);
      e.rt.eol = head.eol && (q == last_live);
      e.rt.eof = head.eof && (q == last_live);
      e.rt.skip = (q == first_live) ? head.skip : '0;
      // display quads keep the fraction bits, writeback quads are rounded
      for (int p = 0; p < 4; p++) begin
        int j;
        bit quiet_display;
        j = 4 * q + p;
        e.rt.protect[p] = prot[j];
        e.rt.pix[p] = {14'(dst[3*j+2]), 14'(dst[3*j+1]), 14'(dst[3*j])};
        quiet_display = quiet;
        if (!e.be) quiet = 1;
        e.bq.pix[p] = {
          10'd1023, 10'(out10(dst[3*j+2])), 10'(out10(dst[3*j+1])), 10'(out10(dst[3*j]))
        };
        quiet = quiet_display;
      end
      e.bq.ctx = head.ctx;
      e.bq.tag = head.tag;
      e.bq.x   = e.rt.x;
      e.bq.y   = e.rt.y;
      for (int p = 0; p < 4; p++) begin
        int dx;
        int dy;
        dx = int'(e.rt.x) + p % 2;
        dy = int'(e.rt.y) + p / 2;
        e.bq.mask[p] = (dx < (int'(glb.width) >> head.scale))
                    && (dy < (int'(glb.height) >> head.scale));
        if (e.be && !e.bq.mask[p] && !quiet) n_outside_image++;
      end
      e.bq.protect = e.rt.protect;
      e.bq.eof = e.rt.eof;
      model_quads.push_back(e);
    end
  endfunction

  function automatic logic [9:0] pick_frac();
    case ($urandom_range(
        0, 5
    ))
      0: return 10'd0;
      1: return 10'd1023;
      2: return 10'd512;
      default: return 10'($urandom());
    endcase
  endfunction

  // pixels of the live quads
  function automatic logic [11:0] live_pixels(input logic [2:0] live);
    logic [11:0] m;
    for (int q = 0; q < 3; q++) m[4*q+:4] = live[q] ? 4'hf : 4'h0;
    return m;
  endfunction

  // a layer's coverage: mostly every live pixel, else a random part of them
  function automatic logic [11:0] pick_cover(input logic [11:0] live);
    logic [11:0] m;
    if ($urandom_range(0, 5) < 3) return live;
    do m = 12'($urandom()) & live; while (m == '0);
    return m;
  endfunction

  // Add the slots of one layer plane by plane. A quad slot gets its own
  // sample positions and texels, and both planes of a YUV layer share them.
  task automatic add_layer_slots(input slot_t sl, input bind_t b, input bit zero_alpha,
                                 input bit white, input bit faint);
    tap_info_t info   [NUM_SAMPLES];
    int        planes;
    int        split;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      info[s].fx = pick_frac();
      info[s].fy = pick_frac();
      info[s].border = ($urandom_range(0, 9) == 0);
      info[s].outside = (b.fmt == FMT_YUV420) ?
          4'h0 : (($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'h0);
      if (info[s].fx == 0 || info[s].fy == 0) n_w0++;
      if (info[s].fx == 1023 || info[s].fy == 1023) n_w_max++;
      if (info[s].outside != 0) n_outside++;
      if (info[s].border) n_border++;
      if (info[s].border && b.fmt == FMT_YUV420) n_yuv_border++;
    end
    planes = (b.fmt == FMT_YUV420) ? 2 : 1;
    // Let the two slots of a YUV layer go different ways: 1 and 2 make the
    // luma slot fill or released alone, 3 and 4 the chroma slot.
    split  = 0;
    if (planes == 2 && !sl.fill && $urandom_range(0, 99) < split_planes) begin
      split = $urandom_range(1, 4);
    end
    if (split == 1 || split == 2) n_split_luma++;
    if (split == 3 || split == 4) n_split_chroma++;
    for (int pl = 0; pl < planes; pl++) begin
      tex_out_t t;
      t.slot = sl;
      t.slot.plane = 1'(pl);
      if (split == 2 * pl + 1) t.slot.fill = 1'b1;
      if (split == 2 * pl + 2) t.slot.released = 1'b1;
      for (int s = 0; s < NUM_SAMPLES; s++) t.info[s] = info[s];
      for (int k = 0; k < NUM_TEXELS; k++) begin
        t.texel[k] = white ? 32'hffff_ffff : $urandom();
        // keep only the lowest bit of each colour so filtered values stay under 16
        if (faint) t.texel[k] &= (b.fmt == FMT_RGB10A2) ? 32'h0010_0401 : 32'h0001_0101;
        if (zero_alpha) begin
          if (b.fmt == FMT_RGB10A2) t.texel[k][31:30] = 2'b00;
          else if (b.fmt == FMT_RGBA8) t.texel[k][31:24] = 8'h00;
        end
      end
      if (zero_alpha && b.fmt != FMT_YUV420) begin
        for (int s = 0; s < NUM_SAMPLES; s++) t.info[s].border = 1'b0;
        t.slot.fill = 1'b0;
      end
      if (sl.group) n_group_slots++;
      else n_quad_slots++;
      gen_slots.push_back(t);
    end
  endtask

  // queue a finished group with its expected quads
  task automatic queue_group();
    int live;
    gen_slots[0].slot.first = 1;
    gen_slots[gen_slots.size()-1].slot.last = 1;
    model_group(gen_slots);
    foreach (model_quads[i]) push_expected(model_quads[i]);
    foreach (gen_slots[i]) slot_q.push_back(gen_slots[i]);
    live = model_quads.size();
    quads_made += live;
    groups_made++;
    epoch_slots += gen_slots.size();
    epoch_bound += (gen_slots.size() > live) ? gen_slots.size() : live;
    // the same groups through a unit with unbounded buffering
    epoch_taken += gen_slots.size();
    epoch_ideal = ((epoch_taken > epoch_ideal) ? epoch_taken : epoch_ideal) + live;
  endtask

  // make the slots of one group and its expected quads
  task automatic make_group();
    slot_t        base;
    logic  [11:0] live_pix;
    int           n;
    int           layer;
    bit           has_mesh;
    bit           has_homography;
    bit           has_yuv;
    gen_slots.delete();
    base = slot_t'({$urandom(), $urandom(), $urandom()});
    base.be = (force_stream < 0) ? ($urandom_range(0, 3) == 0) : force_stream[0];
    // display slots carry their owner as their context
    if (!base.be) base.owner = base.ctx;
    base.y[0] = 1'b0;
    if (base.be) begin
      base.x = COORD_W'($urandom_range(0, (int'(glb.width) >> base.scale) / 2 + 8) * 2);
      base.y = COORD_W'($urandom_range(0, (int'(glb.height) >> base.scale) / 2 + 8) * 2);
    end else begin
      base.x = COORD_W'($urandom_range(0, 680) * 6);
    end
    case ($urandom_range(
        0, 5
    ))
      0: base.live_quads = 3'b001;
      1: base.live_quads = 3'b011;
      default: base.live_quads = 3'b111;
    endcase
    if (force_live != 0) base.live_quads = force_live;
    if (base.live_quads == 3'b001) n_cut1++;
    if (base.live_quads == 3'b011) n_cut2++;
    live_pix = live_pixels(base.live_quads);
    base.bg = 0;
    base.fill = 0;
    base.released = 0;
    base.plane = 0;
    base.group = 1;
    base.quad = 0;
    base.first = 0;
    base.last = 0;
    has_mesh = 0;
    has_homography = 0;
    has_yuv = 0;
    // a homography layer alone keeps the output side busy, mesh layers the slot path
    case (force_mode)
      1: n = 1;
      2: n = $urandom_range(1, 4);
      default: n = $urandom_range(0, 4);
    endcase
    n_layers[n]++;
    if (base.be) n_be++;
    else n_rt[base.eye]++;
    layer = 0;
    for (int i = 0; i < n; i++) begin
      bind_t        b;
      slot_t        sl;
      logic  [11:0] coverage;
      bit           zero_alpha;
      bit           white;
      bit           faint;
      bit           mesh;
      layer = $urandom_range(layer, NUM_LAYERS - (n - i));
      sl = base;
      sl.layer = 2'(layer);
      coverage = (force_mode == 0) ? pick_cover(live_pix) : live_pix;
      if (coverage != live_pix) n_partial++;
      b = binds[sl.eye][sl.bind_bank][sl.layer];
      sl.fill = ($urandom_range(0, 9) == 0);
      if (sl.be && b.protect && !ctx_cfg[sl.ctx].secure) begin
        sl.fill = 1;
        n_be_prot++;
      end
      if (sl.fill) n_fill++;
      if (sl.fill && sl.be && !b.protect && (ctx_cfg[sl.owner].fill != ctx_cfg[sl.ctx].fill)) begin
        n_fill_owner++;
      end
      zero_alpha = ($urandom_range(0, 99) < zero_alpha_layers);
      white = !zero_alpha && ($urandom_range(0, 19) == 0);
      if (white) n_white++;
      faint = zero_alpha && ($urandom_range(0, 1) == 0);
      case (b.fmt)
        FMT_YUV420: n_yuv++;
        FMT_RGB10A2: n_rgb10++;
        default: n_rgba8++;
      endcase
      mesh = (force_mode == 0) ? ($urandom_range(0, 1) == 0) : (force_mode == 2);
      if (mesh) begin
        // one quad slot for each live quad that the layer covers
        for (int q = 0; q < 3; q++) begin
          if (coverage[4*q+:4] == 0) continue;
          sl.group = 0;
          sl.quad  = 2'(q);
          sl.mask  = coverage & (12'hf << (4 * q));
          add_layer_slots(sl, b, zero_alpha, white, faint);
        end
        has_mesh = 1;
        if (b.fmt == FMT_YUV420) n_yuv_mesh++;
      end else begin
        sl.group = 1;
        sl.mask  = coverage;
        add_layer_slots(sl, b, zero_alpha, white, faint);
        has_homography = 1;
        if (b.fmt == FMT_YUV420) n_yuv_group++;
      end
      if (b.fmt == FMT_YUV420) has_yuv = 1;
      layer++;
    end
    if (has_mesh && has_homography && has_yuv) n_mixed++;
    if (gen_slots.size() == 0) begin
      tex_out_t t;
      t = tex_out_t'({$urandom(), $urandom()});
      for (int k = 0; k < NUM_TEXELS; k++) t.texel[k] = $urandom();
      t.slot = base;
      t.slot.bg = 1;
      t.slot.mask = live_pix;
      t.slot.layer = 2'($urandom());
      gen_slots.push_back(t);
      n_bg++;
    end
    queue_group();
  endtask

  // Make a two-layer RGB10A2 group whose output is decided by the +8 in q.
  // Random candidates are tried quietly until the model flags one.
  task automatic make_round_group();
    slot_t base;
    int    tries;
    tries = 0;
    quiet = 1;
    do begin
      gen_slots.delete();
      base = slot_t'({$urandom(), $urandom(), $urandom()});
      base.be = 0;
      base.owner = base.ctx;
      base.x = COORD_W'($urandom_range(0, 680) * 6);
      base.y[0] = 1'b0;
      base.bg = 0;
      base.fill = 0;
      base.released = 0;
      base.plane = 0;
      base.group = 1;
      base.live_quads = 3'b111;
      base.mask = 12'hfff;
      base.first = 0;
      base.last = 0;
      for (int i = 0; i < 2; i++) begin
        tex_out_t t;
        t.slot = base;
        t.slot.layer = 2'((i == 0) ? 0 : $urandom_range(1, NUM_LAYERS - 1));
        for (int s = 0; s < NUM_SAMPLES; s++) begin
          t.info[s].fx = 10'($urandom());
          t.info[s].fy = 10'($urandom());
          t.info[s].border = 1'b0;
          t.info[s].outside = 4'h0;
        end
        for (int k = 0; k < NUM_TEXELS; k++) t.texel[k] = $urandom();
        gen_slots.push_back(t);
      end
      gen_slots[0].slot.first = 1;
      gen_slots[1].slot.last  = 1;
      model_group(gen_slots);
      tries++;
    end while (!q_hit && tries < 100000);
    quiet = 0;
    if (!q_hit) begin
      $display("TEST FAILED: no two-layer group decided by the rounding of q in %0d tries", tries);
      errors++;
    end
    queue_group();
    n_round_quads++;
  endtask

  task automatic randomize_config(input int epoch);
    glb = glb_cfg_t'({16{$urandom()}});
    glb.width = COORD_W'($urandom_range(1, MAX_PANEL / 16) * 16);
    glb.height = COORD_W'($urandom_range(1, MAX_PANEL / 16) * 16);
    for (int e = 0; e < NUM_EYES; e++) glb.bg_color[e] = PIX_W'($urandom());
    if (epoch % 2 == 0) begin
      // studio-range BT.709 with 10 fraction bits
      glb.yuv.coef[0]  = 16'sd1196;
      glb.yuv.coef[1]  = 16'sd0;
      glb.yuv.coef[2]  = 16'sd1842;
      glb.yuv.coef[3]  = 16'sd1196;
      glb.yuv.coef[4]  = -16'sd219;
      glb.yuv.coef[5]  = -16'sd547;
      glb.yuv.coef[6]  = 16'sd1196;
      glb.yuv.coef[7]  = 16'sd2171;
      glb.yuv.coef[8]  = 16'sd0;
      glb.yuv.y_offset = 10'd64;
      glb.yuv.c_offset = 10'd512;
    end else begin
      for (int k = 0; k < 9; k++) glb.yuv.coef[k] = 16'($urandom());
      glb.yuv.y_offset = 10'($urandom());
      glb.yuv.c_offset = 10'($urandom());
    end
    for (int e = 0; e < NUM_EYES; e++)
      for (int bk = 0; bk < SET_BANKS; bk++)
        for (int l = 0; l < NUM_LAYERS; l++) begin
          bind_t b;
          b = bind_t'({8{$urandom()}});
          case ($urandom_range(
              0, 2
          ))
            0: b.fmt = FMT_RGBA8;
            1: b.fmt = FMT_RGB10A2;
            default: b.fmt = FMT_YUV420;
          endcase
          b.protect = ($urandom_range(0, 2) == 0);
          if (zero_alpha_layers > 0 && $urandom_range(0, 1) == 0) b.border[31:24] = 8'h00;
          binds[e][bk][l] = b;
        end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c] = ctx_cfg_t'({8{$urandom()}});
      ctx_cfg[c].secure = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 2) == 0) ctx_cfg[c].fill = '0;
    end
  endtask

  function automatic bit same_rt(input rt_quad_t a, input rt_quad_t b);
    return a === b;
  endfunction

  function automatic void report_quad(input expect_t e);
    if (errors >= 10) return;
    $display("TEST FAILED: quad %0d (be %0d eye %0d) at %0d,%0d differs", checked, e.be, e.eye,
             e.rt.x, e.rt.y);
    $display("  rt_valid %b be_valid %0d", rt_valid, be_valid);
    for (int p = 0; p < 4; p++)
    $display(
        "  pixel %0d got %h prot %0d, expected %h prot %0d",
        p,
        e.be ? 56'(be_quad.pix[p]) : 56'(rt_quad.pix[p]),
        e.be ? be_quad.protect[p] : rt_quad.protect[p],
        e.be ? 56'(e.bq.pix[p]) : 56'(e.rt.pix[p]),
        e.be ? e.bq.protect[p] : e.rt.protect[p]
    );
    if (e.be) $display("  got mask %h expected %h", be_quad.mask, e.bq.mask);
  endfunction

  function automatic void count_checked();
    checked++;
    if (checked % 1000 == 0) $display("checked %0d quads at cycle %0d", checked, cycles);
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d checked", cycles, checked);
      $finish;
    end
    if (!rst_n) begin
      in_valid <= release_pending && (slot_q.size() != 0);
      if (release_pending && slot_q.size() != 0) in_data <= slot_q[0];
      rt_ready <= '0;
      be_ready <= 1'b0;
      if (in_ready || retire_valid) begin
        $display("TEST FAILED: input taken in reset");
        errors++;
      end
    end else begin
      // retire follows every accepted slot
      if (retire_valid !== (in_valid && in_ready)) begin
        $display("TEST FAILED: retire valid %0d for transfer %0d", retire_valid,
                 in_valid && in_ready);
        errors++;
      end
      if (in_valid && in_ready) begin
        if (retire !== in_data.slot) begin
          $display("TEST FAILED: retired slot differs from the accepted one");
          errors++;
        end
        void'(slot_q.pop_front());
        slots_sent++;
        retired++;
      end
      if (!in_valid || in_ready) begin
        if (driving && slot_q.size() != 0 && ($urandom_range(0, 99) < in_rate)) begin
          in_valid <= 1'b1;
          in_data  <= slot_q[0];
        end else begin
          in_valid <= 1'b0;
        end
      end

      // compare each stream in its own order
      if (rt_valid != 0 && $onehot(rt_valid) && (rt_valid & rt_ready) != 0) begin
        if (rt_expected_q.size() == 0) begin
          $display("TEST FAILED: display quad with nothing expected");
          errors++;
        end else begin
          expect_t e;
          e = rt_expected_q.pop_front();
          if (!rt_valid[e.eye] || !same_rt(rt_quad, e.rt)) begin
            errors++;
            report_quad(e);
          end
          count_checked();
        end
      end else if (rt_valid != 0 && !$onehot(rt_valid)) begin
        $display("TEST FAILED: display valid on both eyes");
        errors++;
      end
      if (be_valid && be_ready) begin
        if (be_expected_q.size() == 0) begin
          $display("TEST FAILED: writeback quad with nothing expected");
          errors++;
        end else begin
          expect_t e;
          e = be_expected_q.pop_front();
          if (be_quad !== e.bq) begin
            errors++;
            report_quad(e);
          end
          count_checked();
        end
      end
      // measure the full-rate runs
      if (measuring) begin
        if (in_valid && !in_ready) refused++;
        if (((rt_valid & rt_ready) != 0) || (be_valid && be_ready)) begin
          if (out_count == 0) out_first = cycles;
          out_last = cycles;
          out_count++;
        end
      end
      if (rt_valid != 0 && (rt_valid & rt_ready) == 0) n_stall_rt++;
      if (be_valid && !be_ready) n_stall_be++;
      for (int e = 0; e < NUM_EYES; e++) rt_ready[e] <= ($urandom_range(0, 99) < rt_rate);
      be_ready <= ($urandom_range(0, 99) < be_rate);
    end
  end

  // Clear the counters explicitly, because the simulator starts every variable at a random value.
  function automatic void clear_corners();
    n_w0 = 0;
    n_w_max = 0;
    n_outside = 0;
    n_border = 0;
    n_fill = 0;
    n_fill_owner = 0;
    n_bg = 0;
    foreach (n_layers[i]) n_layers[i] = 0;
    n_partial = 0;
    n_prot_zero_alpha = 0;
    n_be_prot = 0;
    n_be_prot_only = 0;
    n_outside_image = 0;
    n_yuv = 0;
    n_yuv_border = 0;
    n_rgb10 = 0;
    n_rgba8 = 0;
    n_rt[0] = 0;
    n_rt[1] = 0;
    n_be = 0;
    n_stall_rt = 0;
    n_stall_be = 0;
    n_sat_yuv = 0;
    n_color_max = 0;
    n_alpha_max = 0;
    n_blend_sat = 0;
    n_round_half = 0;
    n_white = 0;
    n_q_round = 0;
    n_q_round_out = 0;
    n_round_quads = 0;
    n_prot_faint = 0;
    n_group_slots = 0;
    n_quad_slots = 0;
    n_mixed = 0;
    n_cut1 = 0;
    n_cut2 = 0;
    n_yuv_group = 0;
    n_yuv_mesh = 0;
    n_split_luma = 0;
    n_split_chroma = 0;
  endfunction

  task automatic wait_drain();
    while (expected_count() != 0 || slot_q.size() != 0 || in_valid) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  initial begin
    cycles = 0;
    quads_made = 0;
    groups_made = 0;
    slots_sent = 0;
    retired = 0;
    checked = 0;
    dropped = 0;
    errors = 0;
    driving = 0;
    release_pending = 0;
    zero_alpha_layers = 0;
    force_stream = -1;
    split_planes = 0;
    force_live = '0;
    force_mode = 0;
    measuring = 0;
    out_first = 0;
    out_last = 0;
    out_count = 0;
    refused = 0;
    clear_corners();
    quiet = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    rt_ready = '0;
    be_ready = 1'b0;
    in_data = '0;
    randomize_config(0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // The output takes every writeback quad when offered, so the writeback
    // side is always ready outside the directed case below.
    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      int start;
      zero_alpha_layers = (epoch % 4 == 3) ? 60 : 5;
      randomize_config(epoch);
      in_rate = (epoch % 3 == 0) ? 100 : $urandom_range(30, 100);
      rt_rate = (epoch % 3 == 0) ? 100 : $urandom_range(20, 100);
      be_rate = 100;
      $display("epoch %0d: input rate %0d%%, display ready %0d%%", epoch, in_rate, rt_rate);
      epoch_slots = 0;
      epoch_bound = 0;
      epoch_taken = 0;
      epoch_ideal = 0;
      expected_quads = expected_count();
      for (int g = 0; g < GROUPS_PER_EPOCH; g++) make_group();
      expected_quads = expected_count() - expected_quads;
      start = cycles;
      driving = 1;
      while (expected_count() != 0 || slot_q.size() != 0 || in_valid) @(posedge clk);
      if (in_rate == 100 && rt_rate == 100) begin
        $display(
            "full rate: %0d slots and %0d quads in %0d cycles, %0d at the rate of each group, %0d with unbounded buffering",
            epoch_slots, expected_quads, cycles - start, epoch_bound, epoch_ideal);
      end
      wait_drain();
      driving = 0;
    end

    // Full rate with the output side as the bound: one quad leaves in every
    // cycle from the first quad to the last.
    randomize_config(2);
    in_rate = 100;
    rt_rate = 100;
    be_rate = 100;
    force_live = 3'b111;
    force_mode = 1;
    for (int g = 0; g < RATE_GROUPS; g++) make_group();
    $display("output-bound run: %0d groups of one homography layer", RATE_GROUPS);
    out_count = 0;
    refused   = 0;
    measuring = 1;
    driving   = 1;
    wait_drain();
    measuring = 0;
    $display("output-bound run: %0d quads from cycle %0d to %0d, %0d slots refused", out_count,
             out_first, out_last, refused);
    if (out_count != 3 * RATE_GROUPS || out_last - out_first + 1 != out_count) begin
      $display("TEST FAILED: the output side missed a cycle while groups were waiting");
      errors++;
    end

    // Full rate with the slot path as the bound: every offered slot is taken,
    // with cut groups among whole ones.
    force_live = '0;
    force_mode = 2;
    for (int g = 0; g < RATE_GROUPS; g++) make_group();
    expected_quads = expected_count();
    $display("slot-bound run: %0d groups of one to four mesh layers, %0d quads", RATE_GROUPS,
             expected_quads);
    out_count = 0;
    refused   = 0;
    measuring = 1;
    wait_drain();
    measuring = 0;
    driving = 0;
    force_live = '0;
    force_mode = 0;
    $display("slot-bound run: %0d quads, %0d slots refused", out_count, refused);
    if (out_count != expected_quads || refused != 0) begin
      $display("TEST FAILED: the input waited while the slot path was the bound");
      errors++;
    end

    // groups whose output depends on the rounding of q
    randomize_config(0);
    for (int e = 0; e < NUM_EYES; e++)
    for (int bk = 0; bk < SET_BANKS; bk++)
    for (int l = 0; l < NUM_LAYERS; l++) binds[e][bk][l].fmt = FMT_RGB10A2;
    in_rate = 100;
    rt_rate = 100;
    be_rate = 100;
    $display("rounding of q: making %0d directed groups", ROUND_QUADS);
    for (int g = 0; g < ROUND_QUADS; g++) make_round_group();
    driving = 1;
    wait_drain();
    driving = 0;

    // Display quads pass writeback quads that wait for their side. Two cut
    // writeback groups fill the two entries of the writeback buffer.
    randomize_config(1);
    in_rate = 100;
    rt_rate = 100;
    be_rate = 0;
    force_stream = 1;
    force_live = 3'b001;
    for (int g = 0; g < 2; g++) make_group();
    force_stream = 0;
    force_live   = '0;
    for (int g = 0; g < 40; g++) make_group();
    force_stream = -1;
    $display("writeback side not ready: 2 writeback quads ahead of %0d display quads",
             rt_expected_q.size());
    driving = 1;
    begin
      int waited;
      waited = 0;
      while ((rt_expected_q.size() != 0 || slot_q.size() != 0) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      $display("display quads left %0d after %0d cycles, writeback quads held %0d",
               rt_expected_q.size(), waited, be_expected_q.size());
      if (rt_expected_q.size() != 0 || be_expected_q.size() != 2) begin
        $display("TEST FAILED: display quads waited behind the writeback side");
        errors++;
      end
    end
    be_rate = 100;
    wait_drain();
    driving = 0;

    // YUV layers whose luma or chroma slot alone is fill or released, among
    // whole YUV layers, so a stale luma would show
    randomize_config(2);
    for (int e = 0; e < NUM_EYES; e++)
    for (int bk = 0; bk < SET_BANKS; bk++)
    for (int l = 0; l < NUM_LAYERS; l++) if (l != 3) binds[e][bk][l].fmt = FMT_YUV420;
    in_rate = $urandom_range(50, 100);
    rt_rate = $urandom_range(50, 100);
    be_rate = 100;
    split_planes = 50;
    for (int g = 0; g < 150; g++) make_group();
    split_planes = 0;
    $display("YUV planes apart: %0d layers with the luma slot alone fill, %0d with the chroma slot",
             n_split_luma, n_split_chroma);
    driving = 1;
    wait_drain();
    driving = 0;

    // reset in mid-traffic, then accept in the first cycle after it
    $display("reset in mid-traffic");
    for (int g = 0; g < 80; g++) make_group();
    in_rate = 100;
    rt_rate = 50;
    be_rate = 100;
    driving = 1;
    repeat (40) @(posedge clk);
    driving = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    // drop the groups in flight and restart on a group boundary
    while (slot_q.size() != 0 && !slot_q[0].slot.first) void'(slot_q.pop_front());
    dropped = expected_count();
    rt_expected_q.delete();
    be_expected_q.delete();
    begin
      tex_out_t rest[$];
      rest = slot_q;
      slot_q.delete();
      while (rest.size() != 0) begin
        tex_out_t group[$];
        group.delete();
        do group.push_back(rest.pop_front()); while (!group[group.size()-1].slot.last);
        model_group(group);
        foreach (model_quads[i]) push_expected(model_quads[i]);
        foreach (group[i]) slot_q.push_back(group[i]);
      end
      dropped = dropped - expected_count();
    end
    repeat (2) @(posedge clk);
    release_pending = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    driving = 1;
    @(posedge clk);
    release_pending = 0;
    if (!(in_valid && in_ready)) begin
      $display("TEST FAILED: no transfer in the first cycle after reset");
      errors++;
    end else begin
      $display("transfer accepted in the first cycle after reset");
    end
    wait_drain();
    driving = 0;

    $display("corners: layers 0..4 %0d %0d %0d %0d %0d, partial masks %0d", n_layers[0],
             n_layers[1], n_layers[2], n_layers[3], n_layers[4], n_partial);
    $display(
        "corners: group slots %0d, quad slots %0d, mixed groups %0d, cut to 1 quad %0d, to 2 %0d",
        n_group_slots, n_quad_slots, n_mixed, n_cut1, n_cut2);
    $display("corners: weight 0 %0d, weight 1023 %0d, outside %0d, border %0d, fill %0d, bg %0d",
             n_w0, n_w_max, n_outside, n_border, n_fill, n_bg);
    $display("corners: writeback fill in another owner's colour %0d", n_fill_owner);
    $display(
        "corners: RGBA8 %0d, RGB10A2 %0d, YUV %0d (group %0d, mesh %0d), YUV border %0d, YUV clamped %0d",
        n_rgba8, n_rgb10, n_yuv, n_yuv_group, n_yuv_mesh, n_yuv_border, n_sat_yuv);
    $display("corners: protected with zero alpha %0d, writeback protected %0d", n_prot_zero_alpha,
             n_be_prot);
    $display("corners: protected by the writeback rule alone %0d", n_be_prot_only);
    $display("corners: protected by filtered values under 16 only %0d", n_prot_faint);
    $display("corners: writeback pixels outside the image %0d", n_outside_image);
    $display("corners: white layers %0d, colour 16368 %0d, alpha 16368 %0d", n_white, n_color_max,
             n_alpha_max);
    $display("corners: over clamped at 16368 %0d, output rounded at one half %0d", n_blend_sat,
             n_round_half);
    $display("corners: over steps decided by the rounding of q %0d, outputs %0d in %0d groups",
             n_q_round, n_q_round_out, n_round_quads);
    $display("corners: display eye 0 %0d, eye 1 %0d, writeback %0d, stalls %0d %0d", n_rt[0],
             n_rt[1], n_be, n_stall_rt, n_stall_be);
    if (n_layers[1] == 0 || n_layers[4] == 0 || n_partial == 0 || n_w0 == 0 || n_w_max == 0
        || n_outside == 0 || n_border == 0 || n_fill == 0 || n_fill_owner == 0 || n_bg == 0
        || n_yuv == 0
        || n_yuv_border == 0 || n_sat_yuv == 0 || n_rgb10 == 0 || n_rgba8 == 0
        || n_group_slots == 0 || n_quad_slots == 0 || n_mixed == 0 || n_cut1 == 0 || n_cut2 == 0
        || n_yuv_group == 0 || n_yuv_mesh == 0
        || n_prot_zero_alpha == 0 || n_be_prot == 0 || n_be_prot_only == 0 || n_outside_image == 0
        || n_rt[0] == 0 || n_rt[1] == 0
        || n_be == 0 || n_stall_rt == 0 || n_stall_be == 0 || n_color_max == 0 || n_alpha_max == 0
        || n_blend_sat == 0 || n_round_half == 0 || n_q_round == 0
        || n_q_round_out < ROUND_QUADS || n_prot_faint == 0
        || n_split_luma == 0 || n_split_chroma == 0) begin
      $display("TEST FAILED: a corner was not reached");
      errors++;
    end
    $display(
        "groups %0d, quads %0d, dropped by reset %0d, checked %0d, slots %0d, retired %0d, errors %0d",
        groups_made, quads_made, dropped, checked, slots_sent, retired, errors);
    if (errors == 0 && checked == quads_made - dropped && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
