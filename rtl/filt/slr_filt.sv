// Texel filter and layer composite

module slr_filt
  import slr_pkg::*;
  import slr_filt_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Only some fields of the shared configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                 i_glb,
    input  bind_set_t                i_bind,
    input  ctx_cfg_t  [ NUM_CTX-1:0] i_ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_in_valid,
    output logic                     o_in_ready,
    input  tex_out_t                 i_in,
    output logic      [NUM_EYES-1:0] o_rt_valid,
    input  logic      [NUM_EYES-1:0] i_rt_ready,
    output rt_quad_t                 o_rt,
    output logic                     o_be_valid,
    input  logic                     i_be_ready,
    output be_quad_t                 o_be,
    output logic                     o_retire_valid,
    output slot_t                    o_retire
);

  logic advance;
  logic out_ready;
  logic rt_skid_ready;
  logic rt_skid_valid;
  logic be_skid_ready;
  logic be_skid_valid;
  // Each buffer carries the whole record, and its stream reads only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  out_rec_t rt_skid_out;
  out_rec_t be_skid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  out_rec_t comp_out;

  logic in_valid_r;
  tex_out_t in_r;

  logic tap_valid_r;
  side_t tap_side_r;
  chan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0][NUM_TAPS-1:0] tap_r;
  weight_t [NUM_SAMPLES-1:0] tap_wgt_r;

  logic hprod_valid_r;
  side_t hprod_side_r;
  logic [NUM_SAMPLES-1:0][NUM_LANES-1:0][NUM_TAPS-1:0][HSUM_W-1:0] hprod_r;
  weight_t [NUM_SAMPLES-1:0] hprod_wgt_r;

  logic hsum_valid_r;
  side_t hsum_side_r;
  logic [NUM_SAMPLES-1:0][NUM_LANES-1:0][1:0][HSUM_W-1:0] hsum_r;
  weight_t [NUM_SAMPLES-1:0] hsum_wgt_r;

  logic vprod_valid_r;
  side_t vprod_side_r;
  logic [NUM_SAMPLES-1:0][NUM_LANES-1:0][1:0][VPROD_W-1:0] vprod_r;

  logic filt_valid_r;
  side_t filt_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] filt_r;

  fchan_t [NUM_SAMPLES-1:0] luma_r;
  logic [NUM_SAMPLES-1:0] luma_border_r;

  logic diff_valid_r;
  side_t diff_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] diff_filt_r;
  logic [NUM_SAMPLES-1:0][2:0][YUV_DIFF_W-1:0] diff_r;

  logic conv_valid_r;
  side_t conv_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] conv_filt_r;
  logic [NUM_SAMPLES-1:0][2:0][YUV_PROD_W-1:0] conv_prod_r;

  logic rec_valid_r;
  slot_rec_t rec_r;

  layer_t [NUM_LAYERS-1:0] coll_r;
  logic [2:0] coll_count_r;
  logic [NUM_PIX-1:0] coll_protect_r;
  logic [2:0] coll_flags_r;

  logic [COMP_STAGES:0] comp_valid_r;
  comp_t comp_r[COMP_STAGES+1];

  // Stall only for the output buffer of the finished quad's own stream. Both
  // readies and the stream bit come from flops, so every stage enable is a
  // short path.
  assign out_ready = comp_r[COMP_STAGES].hdr.be ? be_skid_ready : rt_skid_ready;
  assign advance = !comp_valid_r[COMP_STAGES] || out_ready;
  assign o_in_ready = advance && i_rst_n;

  // retire each slot as it is taken
  assign o_retire_valid = i_in_valid && o_in_ready;
  assign o_retire = i_in.slot;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      tap_valid_r <= 1'b0;
      hprod_valid_r <= 1'b0;
      hsum_valid_r <= 1'b0;
      vprod_valid_r <= 1'b0;
      filt_valid_r <= 1'b0;
      diff_valid_r <= 1'b0;
      conv_valid_r <= 1'b0;
      rec_valid_r <= 1'b0;
      comp_valid_r <= '0;
    end else if (advance) begin
      in_valid_r <= i_in_valid;
      tap_valid_r <= in_valid_r;
      hprod_valid_r <= tap_valid_r;
      hsum_valid_r <= hprod_valid_r;
      vprod_valid_r <= hsum_valid_r;
      filt_valid_r <= vprod_valid_r;
      diff_valid_r <= filt_valid_r;
      conv_valid_r <= diff_valid_r;
      rec_valid_r <= conv_valid_r;
      comp_valid_r <= {comp_valid_r[COMP_STAGES-1:0], rec_valid_r && rec_r.side.slot.last};
    end
  end

  // capture input
  always_ff @(posedge i_clk) begin
    if (advance) begin
      in_r <= i_in;
    end
  end

  // unpack texels and substitute border or fill colour
  always_ff @(posedge i_clk) begin
    if (advance) begin
      /* verilator lint_off UNUSEDSIGNAL */
      bind_t    binding;
      ctx_cfg_t ctx;
      /* verilator lint_on UNUSEDSIGNAL */
      rgba_t    border;
      rgba_t    subst;
      logic     is_yuv;
      logic     use_fill;

      use_fill = in_r.slot.fill || in_r.slot.released;
      binding = i_bind[in_r.slot.eye][in_r.slot.bind_bank][in_r.slot.layer];
      ctx = i_ctx_cfg[in_r.slot.ctx];
      border = expand_rgba8(binding.border);
      subst = use_fill ? expand_rgba8(ctx.fill) : border;
      is_yuv = (binding.fmt == FMT_YUV420);

      tap_side_r.slot <= in_r.slot;
      tap_side_r.yuv_luma <= is_yuv && !use_fill && !in_r.slot.plane;
      tap_side_r.yuv_chroma <= is_yuv && !use_fill && in_r.slot.plane;
      tap_side_r.contrib <= !in_r.slot.bg && !(is_yuv && !in_r.slot.plane);
      tap_side_r.protect <= binding.protect && !in_r.slot.bg;
      tap_side_r.be_protect <= in_r.slot.be && binding.protect && !ctx.secure && !in_r.slot.bg;
      tap_side_r.border <= border;

      for (int s = 0; s < NUM_SAMPLES; s++) begin
        tap_side_r.smp_border[s] <= in_r.info[s].border;
        tap_wgt_r[s].x0 <= WGT_W'(WGT_ONE) - WGT_W'(in_r.info[s].fx);
        tap_wgt_r[s].x1 <= WGT_W'(in_r.info[s].fx);
        tap_wgt_r[s].y0 <= WGT_W'(WGT_ONE) - WGT_W'(in_r.info[s].fy);
        tap_wgt_r[s].y1 <= WGT_W'(in_r.info[s].fy);
        for (int k = 0; k < NUM_TAPS; k++) begin
          if (use_fill || in_r.info[s].border || in_r.info[s].outside[k]) begin
            tap_r[s][LANE_COLOR][k] <= subst[s%NUM_CHAN];
            tap_r[s][LANE_ALPHA][k] <= subst[CHAN_A];
          end else begin
            {tap_r[s][LANE_ALPHA][k], tap_r[s][LANE_COLOR][k]} <=
                unpack(binding.fmt, s % NUM_CHAN, in_r.texel[NUM_TAPS*s+k]);
          end
        end
      end
    end
  end

  // horizontal products
  always_ff @(posedge i_clk) begin
    if (advance) begin
      hprod_side_r <= tap_side_r;
      hprod_wgt_r  <= tap_wgt_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          for (int k = 0; k < NUM_TAPS; k++) begin
            logic [WGT_W-1:0] weight;
            weight = (k % 2 == 1) ? tap_wgt_r[s].x1 : tap_wgt_r[s].x0;
            hprod_r[s][l][k] <= HSUM_W'(weight) * HSUM_W'(tap_r[s][l][k]);
          end
        end
      end
    end
  end

  // horizontal sums per tap row
  always_ff @(posedge i_clk) begin
    if (advance) begin
      hsum_side_r <= hprod_side_r;
      hsum_wgt_r  <= hprod_wgt_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          hsum_r[s][l][0] <= hprod_r[s][l][0] + hprod_r[s][l][1];
          hsum_r[s][l][1] <= hprod_r[s][l][2] + hprod_r[s][l][3];
        end
      end
    end
  end

  // vertical products
  always_ff @(posedge i_clk) begin
    if (advance) begin
      vprod_side_r <= hsum_side_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          vprod_r[s][l][0] <= VPROD_W'(hsum_wgt_r[s].y0) * VPROD_W'(hsum_r[s][l][0]);
          vprod_r[s][l][1] <= VPROD_W'(hsum_wgt_r[s].y1) * VPROD_W'(hsum_r[s][l][1]);
        end
      end
    end
  end

  // round to four fraction bits
  always_ff @(posedge i_clk) begin
    if (advance) begin
      filt_side_r <= vprod_side_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          logic [FSUM_W-1:0] sum;
          sum = FSUM_W'(vprod_r[s][l][0]) + FSUM_W'(vprod_r[s][l][1])
              + FSUM_W'(1 << (FILT_SHIFT - 1));
          filt_r[s][l] <= FCH_W'(sum >> FILT_SHIFT);
        end
      end
    end
  end

  // Hold the luma of a YUV quad until its chroma slot reaches the matrix. The
  // chroma slot always follows the luma slot of its quad directly.
  always_ff @(posedge i_clk) begin
    if (advance && filt_valid_r && filt_side_r.yuv_luma) begin
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        luma_r[s] <= filt_r[s][LANE_COLOR];
      end
      luma_border_r <= filt_side_r.smp_border;
    end
  end

  // subtract the matrix offsets
  always_ff @(posedge i_clk) begin
    if (advance) begin
      logic signed [YUV_DIFF_W-1:0] y_offset;
      logic signed [YUV_DIFF_W-1:0] c_offset;

      y_offset = $signed({1'b0, i_glb.yuv.y_offset, FRAC_W'(0)});
      c_offset = $signed({1'b0, i_glb.yuv.c_offset, FRAC_W'(0)});

      diff_side_r <= filt_side_r;
      if (filt_side_r.yuv_chroma) begin
        diff_side_r.smp_border <= filt_side_r.smp_border | luma_border_r;
      end
      diff_filt_r <= filt_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        diff_r[s][0] <= $signed({1'b0, luma_r[s]}) - y_offset;
        diff_r[s][1] <= $signed({1'b0, filt_r[s][LANE_COLOR]}) - c_offset;
        diff_r[s][2] <= $signed({1'b0, filt_r[s][LANE_ALPHA]}) - c_offset;
      end
    end
  end

  // colour matrix products
  always_ff @(posedge i_clk) begin
    if (advance) begin
      conv_side_r <= diff_side_r;
      conv_filt_r <= diff_filt_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        for (int k = 0; k < 3; k++) begin
          conv_prod_r[s][k] <= $signed(i_glb.yuv.coef[NUM_CHAN*(s%NUM_CHAN)+k]) *
              $signed(diff_r[s][k]);
        end
      end
    end
  end

  // final colour and alpha, protection per pixel
  always_ff @(posedge i_clk) begin
    if (advance) begin
      layer_t color;
      color.valid = conv_side_r.contrib;
      color.mask  = conv_side_r.slot.mask;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        logic signed [YUV_SUM_W-1:0] sum;
        logic signed [YUV_SUM_W-1:0] scaled;
        sum = YUV_SUM_W'($signed(conv_prod_r[s][0])) + YUV_SUM_W'($signed(conv_prod_r[s][1])) +
            YUV_SUM_W'($signed(conv_prod_r[s][2])) + YUV_SUM_W'(1 << (YUV_SHIFT - 1));
        scaled = sum >>> YUV_SHIFT;
        if (!conv_side_r.yuv_chroma) begin
          color.color[s] = conv_filt_r[s][LANE_COLOR];
          color.alpha[s] = conv_filt_r[s][LANE_ALPHA];
        end else if (conv_side_r.smp_border[s]) begin
          color.color[s] = {conv_side_r.border[s%NUM_CHAN], FRAC_W'(0)};
          color.alpha[s] = {conv_side_r.border[CHAN_A], FRAC_W'(0)};
        end else begin
          if (scaled < 0) color.color[s] = '0;
          else if (scaled > YUV_SUM_W'(CH_MAX)) color.color[s] = FCH_MAX;
          else color.color[s] = {scaled[CH_W-1:0], FRAC_W'(0)};
          color.alpha[s] = FCH_MAX;
        end
      end
      rec_r.side  <= conv_side_r;
      rec_r.layer <= color;
      for (int p = 0; p < NUM_PIX; p++) begin
        logic nonzero;
        nonzero = 1'b0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          nonzero |= (color.color[NUM_CHAN*p+c] != '0) || (color.alpha[NUM_CHAN*p+c] != '0);
        end
        rec_r.protect[p] <= conv_side_r.slot.mask[p]
                          && ((conv_side_r.contrib && conv_side_r.protect && nonzero)
                              || conv_side_r.be_protect);
      end
    end
  end

  // collect the layers of a quad until its last slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coll_count_r   <= '0;
      coll_protect_r <= '0;
      coll_flags_r   <= '0;
    end else if (advance && rec_valid_r) begin
      if (rec_r.side.slot.last) begin
        coll_count_r   <= '0;
        coll_protect_r <= '0;
        coll_flags_r   <= '0;
      end else begin
        if (rec_r.layer.valid) begin
          coll_count_r <= coll_count_r + 1'b1;
        end
        coll_protect_r <= coll_protect_r | rec_r.protect;
        coll_flags_r <= coll_flags_r
                      | {rec_r.side.slot.sof, rec_r.side.slot.eol, rec_r.side.slot.eof};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && rec_valid_r && !rec_r.side.slot.last && rec_r.layer.valid) begin
      coll_r[coll_count_r[1:0]] <= rec_r.layer;
    end
  end

  // start the quad from the background colour
  always_ff @(posedge i_clk) begin
    if (advance) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_t               slot;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  [COORD_W-1:0] dst_width;
      logic  [COORD_W-1:0] dst_height;
      logic  [COORD_W-1:0] col_odd;
      logic  [COORD_W-1:0] row_odd;

      slot = rec_r.side.slot;
      dst_width = i_glb.width >> slot.scale;
      dst_height = i_glb.height >> slot.scale;
      col_odd = {slot.x[COORD_W-1:1], 1'b1};
      row_odd = {slot.y[COORD_W-1:1], 1'b1};

      comp_r[0].hdr.be <= slot.be;
      comp_r[0].hdr.eye <= slot.eye;
      comp_r[0].hdr.x <= slot.x;
      comp_r[0].hdr.y <= slot.y;
      comp_r[0].hdr.ctx <= slot.ctx;
      comp_r[0].hdr.tag <= slot.tag;

      // Write only pixels inside the destination image. The slot masks cannot
      // be used because pixels that only the background covers are in none.
      comp_r[0].hdr.mask <= {
        (col_odd < dst_width) && (row_odd < dst_height),
        (slot.x < dst_width) && (row_odd < dst_height),
        (col_odd < dst_width) && (slot.y < dst_height),
        (slot.x < dst_width) && (slot.y < dst_height)
      };
      {comp_r[0].hdr.sof, comp_r[0].hdr.eol, comp_r[0].hdr.eof} <=
        coll_flags_r | {slot.sof, slot.eol, slot.eof};
      comp_r[0].protect <= coll_protect_r | rec_r.protect;
      for (int p = 0; p < NUM_PIX; p++) begin
        for (int c = 0; c < NUM_CHAN; c++) begin
          comp_r[0].dst[NUM_CHAN*p+c] <= {i_glb.bg_color[slot.eye][CH_W*c+:CH_W], FRAC_W'(0)};
        end
      end
      comp_r[0].part <= '0;
      comp_r[0].acc  <= '0;
    end
  end

  // Each layer's operands run beside the composite only up to the last
  // stage that blends them.
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    localparam int DEPTH = BLEND_STEPS * (l + 1);

    blend_layer_t pipe_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (advance) begin
        if (3'(l) < coll_count_r) begin
          pipe_r[0] <= blend_layer(coll_r[l]);
        end else if (3'(l) == coll_count_r) begin
          pipe_r[0] <= blend_layer(rec_r.layer);
        end else begin
          pipe_r[0] <= '0;
        end
        for (int k = 1; k < DEPTH; k++) begin
          pipe_r[k] <= pipe_r[k-1];
        end
      end
    end
  end

  // Blend one layer per four stages: two partial products of (16368 - a) d,
  // their sum with the rounding of q and the bias of 512, the rounding shift,
  // then the add with its clamp. Fields that later stages no longer read are
  // cleared, so synthesis drops their flops.
  for (genvar stage = 1; stage <= COMP_STAGES; stage++) begin : g_blend
    localparam int LAYER = (stage - 1) / BLEND_STEPS;
    localparam int STEP = (stage - 1) % BLEND_STEPS;

    always_ff @(posedge i_clk) begin
      if (advance) begin
        comp_t        cur;
        blend_layer_t layer;
        cur   = comp_r[stage-1];
        layer = g_layer[LAYER].pipe_r[stage-1];
        for (int s = 0; s < NUM_SAMPLES; s++) begin
          logic [PROD_W-1:0] prod;
          logic [ BIAS_W-1:0] biased;
          logic [   FCH_W:0] total;
          prod = (PROD_W'(cur.part[s][1]) << SPLIT_W) + PROD_W'(cur.part[s][0])
               + PROD_W'(BLEND_ROUND);
          biased = cur.acc[s] + (cur.acc[s] >> CH_W);
          total = {1'b0, layer.color[s]} + (FCH_W + 1)'(cur.acc[s]);
          case (STEP)
            0: begin
              cur.part[s][0] = PART_W'(layer.transp[s]) * PART_W'(cur.dst[s][SPLIT_W-1:0]);
              cur.part[s][1] = PART_W'(layer.transp[s]) * PART_W'(cur.dst[s][FCH_W-1:SPLIT_W]);
            end
            1: begin
              cur.acc[s]  = BIAS_W'(prod >> FRAC_W);
              cur.part[s] = '0;
            end
            2: begin
              cur.acc[s] = biased >> CH_W;
            end
            default: begin
              if (layer.valid && layer.mask[s/NUM_CHAN]) begin
                cur.dst[s] = (total > (FCH_W + 1)'(FCH_MAX)) ? FCH_MAX : total[FCH_W-1:0];
              end
              cur.acc[s] = '0;
            end
          endcase
        end
        comp_r[stage] <= cur;
      end
    end
  end

  // pass the composite with its fraction bits
  always_comb begin
    comp_out.hdr = comp_r[COMP_STAGES].hdr;
    comp_out.protect = comp_r[COMP_STAGES].protect;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        comp_out.pix[p][FCH_W*c+:FCH_W] = comp_r[COMP_STAGES].dst[NUM_CHAN*p+c];
      end
    end
  end

  // display output buffer
  slr_skid #(
      .WIDTH($bits(out_rec_t))
  ) u_rt_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(comp_valid_r[COMP_STAGES] && !comp_r[COMP_STAGES].hdr.be),
      .o_ready(rt_skid_ready),
      .i_data (comp_out),
      .o_valid(rt_skid_valid),
      .i_ready(i_rt_ready[rt_skid_out.hdr.eye]),
      .o_data (rt_skid_out)
  );

  // writeback output buffer
  slr_skid #(
      .WIDTH($bits(out_rec_t))
  ) u_be_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(comp_valid_r[COMP_STAGES] && comp_r[COMP_STAGES].hdr.be),
      .o_ready(be_skid_ready),
      .i_data (comp_out),
      .o_valid(be_skid_valid),
      .i_ready(i_be_ready),
      .o_data (be_skid_out)
  );

  // display quads
  always_comb begin
    o_rt_valid = '0;
    o_rt_valid[rt_skid_out.hdr.eye] = rt_skid_valid;
    o_rt.x = rt_skid_out.hdr.x;
    o_rt.y = rt_skid_out.hdr.y;
    o_rt.pix = rt_skid_out.pix;
    o_rt.protect = rt_skid_out.protect;
    o_rt.sof = rt_skid_out.hdr.sof;
    o_rt.eol = rt_skid_out.hdr.eol;
    o_rt.eof = rt_skid_out.hdr.eof;
  end

  // writeback quads
  always_comb begin
    o_be_valid = be_skid_valid;
    o_be.ctx = be_skid_out.hdr.ctx;
    o_be.tag = be_skid_out.hdr.tag;
    o_be.x = be_skid_out.hdr.x;
    o_be.y = be_skid_out.hdr.y;
    o_be.mask = be_skid_out.hdr.mask;

    // round writeback pixels to 10 bits
    for (int p = 0; p < NUM_PIX; p++) begin
      o_be.pix[p] = {CH_MAX, PIX_W'(0)};
      for (int c = 0; c < NUM_CHAN; c++) begin
        logic [FCH_W:0] rounded;
        rounded = {1'b0, be_skid_out.pix[p][FCH_W*c+:FCH_W]} + (FCH_W + 1)'(1 << (FRAC_W - 1));
        o_be.pix[p][CH_W*c+:CH_W] = rounded[FCH_W] ? CH_MAX : rounded[FRAC_W+:CH_W];
      end
    end
    o_be.protect = be_skid_out.protect;
    o_be.eof = be_skid_out.hdr.eof;
  end

`ifndef SYNTHESIS
  logic filt_in_range;
  logic dst_in_range;

  always_comb begin
    filt_in_range = 1'b1;
    dst_in_range  = 1'b1;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        filt_in_range &= (filt_r[s][l] <= FCH_MAX);
      end
      dst_in_range &= (comp_r[COMP_STAGES].dst[s] <= FCH_MAX);
    end
  end

  a_filt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filt_valid_r |-> filt_in_range);
  a_dst_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_valid_r[COMP_STAGES] |-> dst_in_range);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rt_valid));
  a_rt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|(o_rt_valid & ~i_rt_ready)) |=> ($stable(
      o_rt_valid
  ) && $stable(
      o_rt
  )));
  a_be_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_be_valid && !i_be_ready) |=> (o_be_valid && $stable(
      o_be
  )));
  a_collect_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_valid_r && rec_r.layer.valid) |-> (coll_count_r < 3'(NUM_LAYERS)));
  a_quad_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_valid_r && rec_r.side.slot.first) |-> (coll_count_r == '0));
  a_chroma_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_valid_r && rec_r.side.yuv_chroma) |-> !rec_r.side.slot.first);
`endif

endmodule
