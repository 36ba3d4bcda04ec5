// Bit-exact reference model

package slr_ref_pkg;

  import slr_ref_types_pkg::*;

  // Function calls are inlined by default in Verilator, which grows a testbench that renders
  // several frames into megabytes of C++. Functions that touch no package variable are kept out
  // of line, and a testbench that renders many frames should call render_eye from one place.

  localparam int FMT_RGBA8 = 0;
  localparam int FMT_RGB10A2 = 1;
  localparam int FMT_YUV420 = 2;

  localparam int CH_MAX = 1023;
  localparam int FRAC_BITS = 4;
  localparam int WIDE_MAX = CH_MAX << FRAC_BITS;
  localparam int POS_MAX = 33554431;
  localparam int POS_MIN = -33554432;
  localparam int UV_MAX = 33554431;
  localparam int UV_MIN = -33554432;
  localparam int UV_FRAC = 10;
  localparam int UV_ONE = 1 << UV_FRAC;
  localparam int UV_HALF = UV_ONE / 2;

  // R, G, B, A of one texel (10 bits) or one filtered sample (four more fraction bits)
  typedef int rgba_t[4];

  // small arithmetic

  function automatic int sat26(longint value);
    if (value > longint'(POS_MAX)) return POS_MAX;
    if (value < longint'(POS_MIN)) return POS_MIN;
    return int'(value);
  endfunction

  function automatic int sat10(longint value);
    if (value > longint'(CH_MAX)) return CH_MAX;
    if (value < 0) return 0;
    return int'(value);
  endfunction

  function automatic int clamp_index(int value, int size);
    if (value < 0) return 0;
    if (value >= size) return size - 1;
    return value;
  endfunction

  // expand an 8-bit component to {c, c[7:6]}
  function automatic int expand8(int value);
    logic [7:0] c;
    c = value[7:0];
    return int'({c, c[7:6]});
  endfunction

  // expand a 2-bit alpha to five copies
  function automatic int expand2(int value);
    logic [1:0] a;
    a = value[1:0];
    return int'({a, a, a, a, a});
  endfunction

  function automatic rgba_t unpack_rgba8(int unsigned word);
    rgba_t color;
    for (int k = 0; k < 4; k++) begin
      color[k] = expand8(int'(word >> (8 * k)));
    end
    return color;
  endfunction

  function automatic rgba_t unpack_rgb10a2(int unsigned word);
    rgba_t color;
    color[0] = int'(word[9:0]);
    color[1] = int'(word[19:10]);
    color[2] = int'(word[29:20]);
    color[3] = expand2(int'(word[31:30]));
    return color;
  endfunction

  // give each 10-bit component four fraction bits
  function automatic rgba_t widen_color(rgba_t color);
    rgba_t result;
    for (int k = 0; k < 4; k++) begin
      result[k] = color[k] << FRAC_BITS;
    end
    return result;
  endfunction

  // round a composited component back to 10 bits
  function automatic int narrow(int value);
    int rounded;
    rounded = (value + (1 << (FRAC_BITS - 1))) >>> FRAC_BITS;
    return (rounded > CH_MAX) ? CH_MAX : rounded;
  endfunction

  function automatic int channel_of(int unsigned word, int c);
    return int'((word >> (10 * c)) & 32'h3ff);
  endfunction

  function automatic int unsigned pack_pixel(int r, int g, int b);
    return (int'(b[9:0]) << 20) | (int'(g[9:0]) << 10) | int'(r[9:0]);
  endfunction

  // positions

  // position of channel c at target (tx, ty), 12 fraction bits
  function automatic void sample_position(input ref_eye_t cfg, input int layer_index, input int tx,
                                          input int ty, input int c, output int px, output int py);
    ref_layer_t layer;
    longint unsigned stride;
    longint sum[2];
    int i;
    int j;
    int ax;
    int ay;

    layer = cfg.layer[layer_index];
    if (!layer.mesh_mode) begin
      px = tx << 11;
      py = ty << 11;
      return;
    end

    stride = longint'(cfg.width) / 16 + 1;
    i = tx >> 5;
    j = ty >> 5;
    ax = tx & 31;
    ay = ty & 31;

    // blend the four vertices of the cell
    sum[0] = 0;
    sum[1] = 0;
    for (int dj = 0; dj < 2; dj++) begin
      for (int di = 0; di < 2; di++) begin
        longint weight;
        longint unsigned vertex;
        int weight_x;
        int weight_y;
        int column;
        int row;
        weight_x = (di != 0) ? ax : 32 - ax;
        weight_y = (dj != 0) ? ay : 32 - ay;
        weight = longint'(weight_x) * longint'(weight_y);
        column = i + di;
        row = j + dj;
        // B_MESH_LO drops bits 5:0 and vertex addresses wrap at 2^40
        vertex = ((layer.mesh_base & ~64'h3F) + (longint'(row) * stride + longint'(column)) * 32)
            & 64'hFF_FFFF_FFFF;
        for (int coord = 0; coord < 2; coord++) begin
          int unsigned raw;
          raw = slr_tb_mem_pkg::read32(vertex + longint'(8 * c + 4 * coord));
          sum[coord] += weight * longint'(int'(raw));
        end
      end
    end
    px = sat26(sum[0] >>> 14);
    py = sat26(sum[1] >>> 14);
  endfunction

  // homography and divide

  function automatic void homography(input int h[9], input int px, input int py,
                                     output longint x, output longint y, output longint w);
    x = ((longint'(h[0]) * longint'(px) + longint'(h[1]) * longint'(py)) >>> 2)
        + (longint'(h[2]) <<< 18);
    y = ((longint'(h[3]) * longint'(px) + longint'(h[4]) * longint'(py)) >>> 2)
        + (longint'(h[5]) <<< 18);
    w = ((longint'(h[6]) * longint'(px) + longint'(h[7]) * longint'(py)) >>> 2)
        + (longint'(h[8]) <<< 26);
  endfunction

  // leading one of a positive value, -1 for zero
  function automatic int leading_one(longint value);
    for (int b = 62; b >= 0; b--) begin
      if (value[b]) return b;
    end
    return -1;
  endfunction

  // sat26((4 t r + 2^(shift - 1)) >> shift) with the full product, rounded to nearest
  function automatic int scale_by_reciprocal(longint t, longint r, int shift);
    /* verilator no_inline_task */
    logic signed [127:0] product;
    logic signed [127:0] factor;
    product = {{64{t[63]}}, t};
    factor = {{64{r[63]}}, r};
    product = (product * factor) <<< 2;
    if (shift > 0) begin
      product += 128'sd1 <<< (shift - 1);
    end
    product = product >>> shift;
    if (product > 128'(UV_MAX)) return UV_MAX;
    if (product < 128'(UV_MIN)) return UV_MIN;
    return int'(product[31:0]);
  endfunction

  function automatic longint reciprocal(longint m);
    return ((64'sd1 <<< 47) - 1) / m;
  endfunction

  // perspective divide, (u, v) with 10 fraction bits rounded to nearest
  function automatic void divide(input int w_thresh, input longint x, input longint y,
                                 input longint w, output bit border, output int u, output int v);
    /* verilator no_inline_task */
    longint threshold;
    longint m;
    longint r;
    int n;

    threshold = longint'(w_thresh) <<< 26;
    u = 0;
    v = 0;
    border = (w <= threshold) || (w < 64'sd65536);
    if (border) return;

    n = leading_one(w);
    m = (n >= 23) ? (w >>> (n - 23)) : (w <<< (23 - n));
    r = reciprocal(m);
    u = scale_by_reciprocal(x >>> 16, r, n - 16);
    v = scale_by_reciprocal(y >>> 16, r, n - 16);
  endfunction

  // (u, v) of channel c of one layer at target (tx, ty)
  function automatic void sample_uv(input ref_eye_t cfg, input int layer_index, input int tx,
                                    input int ty, input int c, output bit border, output int u,
                                    output int v);
    int px;
    int py;
    longint x;
    longint y;
    longint w;
    sample_position(cfg, layer_index, tx, ty, c, px, py);
    homography(cfg.layer[layer_index].h, px, py, x, y, w);
    divide(cfg.w_thresh, x, y, w, border, u, v);
  endfunction

  // texel reads

  function automatic rgba_t read_texel(ref_layer_t layer, int i, int j);
    longint unsigned address;
    int unsigned word;
    if (i < 0 || i >= layer.width || j < 0 || j >= layer.height) begin
      return unpack_rgba8(layer.border);
    end
    address = layer.base + longint'(j) * longint'(layer.pitch) + longint'(i) * 4;
    word = slr_tb_mem_pkg::read32(address);
    if (layer.fmt == FMT_RGB10A2) return unpack_rgb10a2(word);
    return unpack_rgba8(word);
  endfunction

  function automatic int read_luma(ref_layer_t layer, int i, int j);
    longint unsigned address;
    shortint unsigned sample;
    i = clamp_index(i, layer.width);
    j = clamp_index(j, layer.height);
    address = layer.base + longint'(j) * longint'(layer.pitch) + longint'(i) * 2;
    sample = slr_tb_mem_pkg::read16(address);
    return int'(sample[15:6]);
  endfunction

  // Cb in [0], Cr in [1]
  function automatic rgba_t read_chroma(ref_layer_t layer, int i, int j);
    rgba_t chroma;
    longint unsigned address;
    int unsigned word;
    i = clamp_index(i, (layer.width + 1) / 2);
    j = clamp_index(j, (layer.height + 1) / 2);
    address = layer.chroma_base + longint'(j) * longint'(layer.pitch) + longint'(i) * 4;
    word = slr_tb_mem_pkg::read32(address);
    chroma[0] = int'(word[15:6]);
    chroma[1] = int'(word[31:22]);
    chroma[2] = 0;
    chroma[3] = 0;
    return chroma;
  endfunction

  // bilinear filter

  // taps (i0, j0) and weights of a texel coordinate pair
  function automatic void bilinear_taps(input int u, input int v, output int i0, output int j0,
                                        output int weight[4]);
    int su;
    int sv;
    int fx;
    int fy;
    su = u - UV_HALF;
    sv = v - UV_HALF;
    i0 = su >>> UV_FRAC;
    j0 = sv >>> UV_FRAC;
    fx = su & (UV_ONE - 1);
    fy = sv & (UV_ONE - 1);
    weight[0] = (UV_ONE - fx) * (UV_ONE - fy);
    weight[1] = fx * (UV_ONE - fy);
    weight[2] = (UV_ONE - fx) * fy;
    weight[3] = fx * fy;
  endfunction

  // drop 16 of the 20 weight bits, keeping four fraction bits
  function automatic int filter_round(longint sum);
    return int'((sum + (64'sd1 <<< 15)) >>> 16);
  endfunction

  // RGBA8 or RGB10A2 layer at (u, v), border taps outside
  function automatic rgba_t filter_rgba(ref_layer_t layer, bit border, int u, int v);
    rgba_t result;
    rgba_t tap;
    longint sum[4];
    int i0;
    int j0;
    int weight[4];

    if (border) return widen_color(unpack_rgba8(layer.border));

    bilinear_taps(u, v, i0, j0, weight);
    sum = '{default: 0};
    for (int t = 0; t < 4; t++) begin
      tap = read_texel(layer, i0 + (t & 1), j0 + (t >> 1));
      for (int k = 0; k < 4; k++) begin
        sum[k] += longint'(weight[t]) * longint'(tap[k]);
      end
    end
    for (int k = 0; k < 4; k++) begin
      result[k] = filter_round(sum[k]);
    end
    return result;
  endfunction

  // filtered Y, Cb, Cr of a YUV layer at luma (u, v), taps clamped
  function automatic rgba_t filter_yuv_planes(ref_eye_t cfg, ref_layer_t layer, int u, int v);
    rgba_t result;
    rgba_t chroma;
    longint sum[3];
    int i0;
    int j0;
    int weight[4];
    int uc;
    int vc;

    // luma at (u, v)
    bilinear_taps(u, v, i0, j0, weight);
    sum = '{default: 0};
    for (int t = 0; t < 4; t++) begin
      sum[0] += longint'(weight[t]) * longint'(read_luma(layer, i0 + (t & 1), j0 + (t >> 1)));
    end

    // chroma at the sited half-resolution point
    uc = (u + UV_HALF * int'(cfg.site_x)) >>> 1;
    vc = (v + UV_HALF * int'(cfg.site_y)) >>> 1;
    bilinear_taps(uc, vc, i0, j0, weight);
    for (int t = 0; t < 4; t++) begin
      chroma = read_chroma(layer, i0 + (t & 1), j0 + (t >> 1));
      sum[1] += longint'(weight[t]) * longint'(chroma[0]);
      sum[2] += longint'(weight[t]) * longint'(chroma[1]);
    end

    for (int k = 0; k < 3; k++) begin
      result[k] = filter_round(sum[k]);
    end
    result[3] = 0;
    return result;
  endfunction

  // matrix row c applied to filtered Y, Cb, Cr, 10-bit result
  function automatic int yuv_to_channel(ref_eye_t cfg, rgba_t ycc, int c);
    /* verilator no_inline_task */
    longint sum;
    longint coef[3];
    int centred[3];
    for (int k = 0; k < 3; k++) begin
      shortint m;
      m = shortint'(cfg.yuv_m[3 * c + k]);
      coef[k] = longint'(m);
    end
    centred[0] = ycc[0] - (cfg.yuv_y_offset << FRAC_BITS);
    centred[1] = ycc[1] - (cfg.yuv_c_offset << FRAC_BITS);
    centred[2] = ycc[2] - (cfg.yuv_c_offset << FRAC_BITS);
    sum = 8192;
    for (int k = 0; k < 3; k++) begin
      sum += coef[k] * longint'(centred[k]);
    end
    return sat10(sum >>> 14);
  endfunction

  // one layer, one channel

  // filtered colour s and alpha a of channel c of a layer, four fraction bits
  function automatic void sample_layer(input ref_eye_t cfg, input int layer_index, input int tx,
                                       input int ty, input int c, output int s, output int a);
    ref_layer_t layer;
    rgba_t color;
    bit border;
    int u;
    int v;

    layer = cfg.layer[layer_index];

    // halted or resetting owner shows its fill colour
    if (cfg.ctx_halted[layer.owner_ctx & 7]) begin
      color = widen_color(unpack_rgba8(cfg.ctx_fill[layer.owner_ctx & 7]));
      s = color[c];
      a = color[3];
      return;
    end

    sample_uv(cfg, layer_index, tx, ty, c, border, u, v);

    if (layer.fmt == FMT_YUV420) begin
      if (border || u < 0 || longint'(u) > longint'(UV_ONE) * layer.width || v < 0
          || longint'(v) > longint'(UV_ONE) * layer.height) begin
        color = widen_color(unpack_rgba8(layer.border));
        s = color[c];
        a = color[3];
      end else begin
        color = filter_yuv_planes(cfg, layer, u, v);
        s = yuv_to_channel(cfg, color, c) << FRAC_BITS;
        a = WIDE_MAX;
      end
      return;
    end

    color = filter_rgba(layer, border, u, v);
    s = color[c];
    a = color[3];
  endfunction

  // fill colour of a layer's owner, channel c and alpha
  function automatic void fill_sample(input ref_eye_t cfg, input int layer_index, input int c,
                                      output int s, output int a);
    rgba_t color;
    color = widen_color(unpack_rgba8(cfg.ctx_fill[cfg.layer[layer_index].owner_ctx & 7]));
    s = color[c];
    a = color[3];
  endfunction

  // composition

  // blend one layer over d, all with four fraction bits
  function automatic int over(int s, int a, int d);
    int t;
    int q;
    int scaled;
    t = (WIDE_MAX - a) * d;
    q = (t + 8) >> 4;
    scaled = (q + 512 + ((q + 512) >> 10)) >> 10;
    return (s + scaled > WIDE_MAX) ? WIDE_MAX : s + scaled;
  endfunction

  function automatic bit layer_covers(ref_eye_t cfg, int layer_index, int x, int y);
    ref_layer_t layer;
    layer = cfg.layer[layer_index];
    return layer.owner_valid && layer.enable && x >= layer.x0 && x < layer.x1 && y >= layer.y0
        && y < layer.y1;
  endfunction

  // Composite one pixel with four fraction bits per channel. (x, y) is the panel pixel tested
  // against the rectangles and (tx, ty) the doubled sample point. With skip_protected set,
  // protected layers are not read and mark their covered pixels, as for a writeback job of a
  // non-secure context.
  function automatic void compose_pixel_wide(input ref_eye_t cfg, input int x, input int y,
                                             input int tx, input int ty,
                                             input bit skip_protected, output int d[3],
                                             output bit prot);
    compose_pixel_released(cfg, x, y, tx, ty, skip_protected, 4'h0, d, prot);
  endfunction

  // Composite one pixel with the layers flagged in released shown in their owners' fill
  // colours, as the filter does for a slot that the texel cache completed as fill.
  function automatic void compose_pixel_released(input ref_eye_t cfg, input int x, input int y,
                                                 input int tx, input int ty,
                                                 input bit skip_protected,
                                                 input bit [3:0] released, output int d[3],
                                                 output bit prot);
    prot = 0;
    for (int c = 0; c < 3; c++) begin
      d[c] = channel_of(cfg.bg, c) << FRAC_BITS;
    end

    for (int l = 0; l < 4; l++) begin
      bit gave;
      if (!layer_covers(cfg, l, x, y)) continue;
      if (skip_protected && cfg.layer[l].protect) begin
        prot = 1;
        continue;
      end
      gave = 0;
      for (int c = 0; c < 3; c++) begin
        int s;
        int a;
        if (released[l]) begin
          fill_sample(cfg, l, c, s, a);
        end else begin
          sample_layer(cfg, l, tx, ty, c, s, a);
        end
        if (s != 0 || a != 0) gave = 1;
        d[c] = over(s, a, d[c]);
      end
      if (cfg.layer[l].protect && gave) prot = 1;
    end
  endfunction

  // composited pixel rounded to the 10-bit output component
  function automatic void compose_pixel(input ref_eye_t cfg, input int x, input int y,
                                        input int tx, input int ty, input bit skip_protected,
                                        output int unsigned word, output bit prot);
    int d[3];
    compose_pixel_wide(cfg, x, y, tx, ty, skip_protected, d, prot);
    word = pack_pixel(narrow(d[0]), narrow(d[1]), narrow(d[2]));
  endfunction

  // composited display pixel (x, y) before sharpen
  function automatic void compose_display_pixel(input ref_eye_t cfg, input int x, input int y,
                                                output int unsigned word, output bit prot);
    compose_pixel(cfg, x, y, 2 * x + 1, 2 * y + 1, 1'b0, word, prot);
  endfunction

  // sharpen

  // Sharpen a composited frame. wide_in holds channel c of pixel p at 3 p + c with four
  // fraction bits (0 to 16368), and the result is 10-bit pixel words.
  function automatic void sharpen_frame(input ref_eye_t cfg, input int wide_in[],
                                        input bit prot_in[], output int unsigned pix_out[],
                                        output bit prot_out[]);
    bit no_skip[];
    sharpen_frame_skip(cfg, wide_in, prot_in, no_skip, pix_out, prot_out);
  endfunction

  // Sharpen with skipped row pairs. A row whose neighbour above or below was skipped
  // replicates its own row in that neighbour's place, as at the frame's edges. skipped
  // holds one flag per row and may be empty.
  function automatic void sharpen_frame_skip(input ref_eye_t cfg, input int wide_in[],
                                             input bit prot_in[], input bit skipped[],
                                             output int unsigned pix_out[],
                                             output bit prot_out[]);
    /* verilator no_inline_task */
    int width;
    int height;
    int shift;
    int rnd;
    int kernel[9];

    width = cfg.width;
    height = cfg.height;
    pix_out = new[width * height];
    prot_out = new[width * height];

    if (!cfg.sharp_en) begin
      for (int p = 0; p < width * height; p++) begin
        pix_out[p] = pack_pixel(narrow(wide_in[3*p]), narrow(wide_in[3*p+1]),
                                narrow(wide_in[3*p+2]));
        prot_out[p] = prot_in[p];
      end
      return;
    end

    shift = (cfg.sharp_shift & 15) + FRAC_BITS;
    rnd = 1 << (shift - 1);
    for (int k = 0; k < 9; k++) begin
      byte coef;
      coef = byte'(cfg.sharp_k[k]);
      kernel[k] = int'(coef);
    end

    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        longint sum[3];
        bit any;
        sum = '{default: 0};
        any = 0;

        // 3x3 window with edge replication
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 3; j++) begin
            int p;
            int row;
            row = clamp_index(y + i - 1, height);
            if (skipped.size() == height && skipped[row]) begin
              row = y;
            end
            p = row * width + clamp_index(x + j - 1, width);
            any |= prot_in[p];
            for (int c = 0; c < 3; c++) begin
              sum[c] += longint'(kernel[3 * i + j]) * longint'(wide_in[3*p+c]);
            end
          end
        end

        for (int c = 0; c < 3; c++) begin
          sum[c] = (sum[c] + longint'(rnd)) >>> shift;
        end
        pix_out[y*width+x] = pack_pixel(sat10(sum[0]), sat10(sum[1]), sat10(sum[2]));
        prot_out[y*width+x] = any;
      end
    end
  endfunction

  // frames

  // Eye frame in raster order after sharpen and before protected blanking.
  function automatic void render_eye(input ref_eye_t cfg, output int unsigned pix[],
                                     output bit prot[]);
    bit no_skip[];
    render_eye_skip(cfg, no_skip, pix, prot);
  endfunction

  // Eye frame with the rows flagged in skipped left out of the sharpen windows. The pixels
  // of skipped rows themselves are computed as usual, though the output never shows them.
  function automatic void render_eye_skip(input ref_eye_t cfg, input bit skipped[],
                                          output int unsigned pix[], output bit prot[]);
    byte unsigned none[];
    render_eye_released(cfg, skipped, none, pix, prot);
  endfunction

  // Eye frame with released layers. released holds a mask of layers per pixel, whose bit l
  // shows layer l in its owner's fill colour ahead of the sharpen, and may be empty.
  function automatic void render_eye_released(input ref_eye_t cfg, input bit skipped[],
                                              input byte unsigned released[],
                                              output int unsigned pix[], output bit prot[]);
    int composed[];
    bit composed_prot[];

    composed = new[3 * cfg.width * cfg.height];
    composed_prot = new[cfg.width * cfg.height];
    for (int y = 0; y < cfg.height; y++) begin
      for (int x = 0; x < cfg.width; x++) begin
        int p;
        int d[3];
        p = y * cfg.width + x;
        compose_pixel_released(cfg, x, y, 2 * x + 1, 2 * y + 1, 1'b0,
                               (released.size() == cfg.width * cfg.height) ? released[p][3:0] : 4'h0,
                               d, composed_prot[p]);
        for (int c = 0; c < 3; c++) begin
          composed[3*p+c] = d[c];
        end
      end
    end

    sharpen_frame_skip(cfg, composed, composed_prot, skipped, pix, prot);
  endfunction

  // destination word of a writeback pixel
  function automatic int unsigned writeback_word(int unsigned pixel, int fmt);
    logic [9:0] r;
    logic [9:0] g;
    logic [9:0] b;
    r = pixel[9:0];
    g = pixel[19:10];
    b = pixel[29:20];
    if (fmt == FMT_RGB10A2) return {2'b11, b, g, r};
    return {8'hff, b[9:2], g[9:2], r[9:2]};
  endfunction

  // Writeback image of (width >> scale) x (height >> scale) destination words in raster order,
  // RGBA8 or RGB10A2 as the descriptor's format. A protected pixel is written black when the
  // job's context is not secure. prot gives each pixel's protected flag.
  function automatic void render_writeback(input ref_eye_t cfg, input int scale, input int fmt,
                                           input int job_ctx, output int unsigned words[],
                                           output bit prot[]);
    int dest_width;
    int dest_height;
    bit secure;

    dest_width = cfg.width >> scale;
    dest_height = cfg.height >> scale;
    secure = cfg.ctx_secure[job_ctx & 7];
    words = new[dest_width * dest_height];
    prot = new[dest_width * dest_height];

    for (int dy = 0; dy < dest_height; dy++) begin
      for (int dx = 0; dx < dest_width; dx++) begin
        int tx;
        int ty;
        int unsigned pixel;
        bit pixel_prot;
        tx = (2 * dx + 1) << scale;
        ty = (2 * dy + 1) << scale;
        compose_pixel(cfg, tx >> 1, ty >> 1, tx, ty, !secure, pixel, pixel_prot);
        if (pixel_prot && !secure) pixel = 0;
        words[dy*dest_width+dx] = writeback_word(pixel, fmt);
        prot[dy*dest_width+dx] = pixel_prot;
      end
    end
  endfunction

  // configuration helpers

  // eye with register reset values and no layer
  function automatic ref_eye_t default_eye(int width, int height);
    ref_eye_t cfg;
    cfg.width = width;
    cfg.height = height;
    cfg.bg = 0;
    cfg.w_thresh = 32'h0000_0100;
    cfg.sharp_en = 0;
    cfg.sharp_k = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
    cfg.sharp_shift = 0;
    cfg.yuv_m = '{default: 0};
    cfg.yuv_y_offset = 0;
    cfg.yuv_c_offset = 0;
    cfg.site_x = 0;
    cfg.site_y = 0;
    for (int c = 0; c < 8; c++) begin
      cfg.ctx_halted[c] = 0;
      cfg.ctx_fill[c] = 0;
      cfg.ctx_secure[c] = 0;
    end
    for (int l = 0; l < 4; l++) begin
      cfg.layer[l] = default_layer();
    end
    return cfg;
  endfunction

  // disabled layer with an identity pose
  function automatic ref_layer_t default_layer();
    ref_layer_t layer;
    layer.owner_valid = 0;
    layer.owner_ctx = 0;
    layer.enable = 0;
    layer.fmt = FMT_RGBA8;
    layer.mesh_mode = 0;
    layer.protect = 0;
    layer.base = 0;
    layer.chroma_base = 0;
    layer.mesh_base = 0;
    layer.pitch = 0;
    layer.width = 1;
    layer.height = 1;
    layer.border = 0;
    layer.h = '{32'h0100_0000, 0, 0, 0, 32'h0100_0000, 0, 0, 0, 32'h0100_0000};
    layer.x0 = 0;
    layer.y0 = 0;
    layer.x1 = 0;
    layer.y1 = 0;
    return layer;
  endfunction

endpackage
