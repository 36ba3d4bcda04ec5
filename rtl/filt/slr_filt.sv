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

  localparam int STREAMS = NUM_EYES + 1;
  localparam int STREAM_W = $clog2(STREAMS);

  logic advance;
  logic advance_front;
  logic out_ready;
  logic rt_skid_ready;
  logic rt_skid_valid;
  logic be_skid_ready;
  // The display buffer carries the whole record, and its stream reads only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  out_rec_t rt_skid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  out_rec_t comp_out;
  be_quad_t be_quad;

  logic in_valid_r;
  tex_out_t in_r;
  logic [STREAM_W-1:0] in_stream;
  logic [STREAMS-1:0] luma_fill_r;

  logic tap_valid_r;
  side_t tap_side_r;
  chan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0][NUM_TAPS-1:0] tap_r;
  weight_t [NUM_SAMPLES-1:0] tap_wgt_r;

  logic hprod_valid_r;
  side_t hprod_side_r;
  logic [NUM_SAMPLES-1:0][WEIGHT_W-1:0] hprod_fy_r;
  logic hsum_valid_r;
  side_t hsum_side_r;
  logic [NUM_SAMPLES-1:0][WEIGHT_W-1:0] hsum_fy_r;
  logic vprod_valid_r;
  side_t vprod_side_r;
  logic filt_valid_r;
  side_t filt_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] filt;

  // The siting bits are used before the cache.
  /* verilator lint_off UNUSEDSIGNAL */
  yuv_cfg_t yuv_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAM_W-1:0] filt_stream;
  fchan_t [STREAMS-1:0][NUM_SAMPLES-1:0] luma_r;
  logic [STREAMS-1:0][NUM_SAMPLES-1:0] luma_border_r;

  logic diff_valid_r;
  side_t diff_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] diff_filt_r;
  fchan_t [GROUP_CHAN-1:0] matrix_luma;
  fchan_t [GROUP_CHAN-1:0] matrix_cb;
  fchan_t [GROUP_CHAN-1:0] matrix_cr;
  fchan_t [GROUP_CHAN-1:0] matrix_color;

  logic conv_valid_r;
  side_t conv_side_r;
  fchan_t [NUM_SAMPLES-1:0][NUM_LANES-1:0] conv_filt_r;

  logic rec_valid_r;
  slot_rec_t rec_r;

  logic [STREAM_W-1:0] rec_stream;
  logic [STREAMS-1:0][NUM_LAYERS-1:0][GROUP_PIX-1:0] coll_mask_r;
  fchan_t [STREAMS-1:0][NUM_LAYERS-1:0][GROUP_CHAN-1:0] coll_color_r;
  fchan_t [STREAMS-1:0][NUM_LAYERS-1:0][GROUP_CHAN-1:0] coll_alpha_r;
  group_hdr_t [STREAMS-1:0] coll_hdr_r;
  logic [STREAMS-1:0][GROUP_PIX-1:0] coll_protect_r;
  logic coll_done_r;
  logic [STREAM_W-1:0] coll_stream_r;
  group_hdr_t done_hdr;

  queue_entry_t [QUEUE_QUADS-1:0] queue_r;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_CNT_W-1:0] live_count;
  logic [GROUP_QUADS-1:0][QUAD_W-1:0] live_quad;
  logic queue_room;
  logic queue_load;
  logic emit;
  queue_entry_t head;

  logic [COMP_STAGES:0] comp_valid_r;
  comp_t [COMP_STAGES:0] comp_r;
  fchan_t [NUM_SAMPLES-1:0] start_dst_r;
  fchan_t [NUM_LAYERS-1:0][NUM_SAMPLES-1:0] blend_dst;

  // Stall only for the output buffer of the finished quad's own stream. Both
  // readies and the stream bit come from flops, so every stage enable is a
  // short path.
  assign out_ready = comp_r[COMP_STAGES].hdr.be ? be_skid_ready : rt_skid_ready;
  assign advance = !comp_valid_r[COMP_STAGES] || out_ready;

  // Hold the slot path while a finished group waits for room in the quad
  // queue. The quad that leaves in the same cycle counts as room.
  assign queue_room = (QUEUE_CNT_W'(QUEUE_QUADS) - queue_count_r + QUEUE_CNT_W'(queue_count_r != '0))
      >= live_count;
  assign queue_load = advance && coll_done_r && queue_room;
  assign advance_front = advance && (!coll_done_r || queue_room);
  assign o_in_ready = advance_front && i_rst_n;

  // retire each slot as it is taken
  assign o_retire_valid = i_in_valid && o_in_ready;
  assign o_retire = i_in.slot;

  assign emit = advance && (queue_count_r != '0);
  assign head = queue_r[queue_rd_r];

  // number the live quads of the finished group from the left
  assign done_hdr = coll_hdr_r[coll_stream_r];

  always_comb begin
    live_count = '0;
    live_quad  = '0;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      if (done_hdr.live_quads[q]) begin
        live_quad[live_count[QUAD_W-1:0]] = QUAD_W'(q);
        live_count = live_count + 1'b1;
      end
    end
  end

  // queue position of a sum of position and count
  function automatic logic [QUEUE_PTR_W-1:0] wrap(input logic [QUEUE_SUM_W-1:0] sum);
    return QUEUE_PTR_W'((sum >= QUEUE_SUM_W'(QUEUE_QUADS)) ? sum - QUEUE_SUM_W'(QUEUE_QUADS) : sum);
  endfunction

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
    end else if (advance_front) begin
      in_valid_r <= i_in_valid;
      tap_valid_r <= in_valid_r;
      hprod_valid_r <= tap_valid_r;
      hsum_valid_r <= hprod_valid_r;
      vprod_valid_r <= hsum_valid_r;
      filt_valid_r <= vprod_valid_r;
      diff_valid_r <= filt_valid_r;
      conv_valid_r <= diff_valid_r;
      rec_valid_r <= conv_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_valid_r <= '0;
    end else if (advance) begin
      comp_valid_r <= {comp_valid_r[COMP_STAGES-1:0], emit};
    end
  end

  // capture input
  always_ff @(posedge i_clk) begin
    if (advance_front) begin
      in_r <= i_in;
    end
  end

  // Pass the fill of a luma slot on to the chroma slot that follows it in
  // its stream, so a YUV layer is filled whole when either slot is and a
  // chroma slot never meets a stale luma.
  assign in_stream = in_r.slot.be ? STREAM_W'(NUM_EYES) : STREAM_W'(in_r.slot.eye);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_fill_r <= '0;
    end else if (advance_front && in_valid_r && !in_r.slot.plane) begin
      luma_fill_r[in_stream] <= in_r.slot.fill || in_r.slot.released;
    end
  end

  // unpack texels and substitute border or fill colour
  always_ff @(posedge i_clk) begin
    if (advance_front) begin
      /* verilator lint_off UNUSEDSIGNAL */
      bind_t    binding;
      ctx_cfg_t ctx;
      /* verilator lint_on UNUSEDSIGNAL */
      rgba_t    border;
      rgba_t    subst;
      logic     is_yuv;
      logic     use_fill;

      use_fill = in_r.slot.fill || in_r.slot.released
          || (in_r.slot.plane && luma_fill_r[in_stream]);
      binding = i_bind[in_r.slot.eye][in_r.slot.bind_bank][in_r.slot.layer];
      ctx = i_ctx_cfg[in_r.slot.ctx];
      border = expand_rgba8(binding.border);
      subst = use_fill ? expand_rgba8(i_ctx_cfg[in_r.slot.owner].fill) : border;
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
        tap_wgt_r[s].fx <= in_r.info[s].fx;
        tap_wgt_r[s].fy <= in_r.info[s].fy;
        for (int k = 0; k < NUM_TAPS; k++) begin
          chan_t [NUM_LANES-1:0] lanes;
          if (use_fill || in_r.info[s].border || in_r.info[s].outside[k]) begin
            lanes = spread(subst, in_r.slot.group, s % NUM_CHAN);
          end else begin
            lanes = unpack(binding.fmt, in_r.slot.group, s % NUM_CHAN, in_r.texel[NUM_TAPS*s+k]);
          end
          for (int l = 0; l < NUM_LANES; l++) begin
            tap_r[s][l][k] <= lanes[l];
          end
        end
      end
    end
  end

  // Filter every lane of every sample. The slot attributes run beside the
  // four stages of the filters, and fy reaches the filters of a sample from
  // one shared copy when their vertical products start.
  always_ff @(posedge i_clk) begin
    if (advance_front) begin
      hprod_side_r <= tap_side_r;
      hsum_side_r  <= hprod_side_r;
      vprod_side_r <= hsum_side_r;
      filt_side_r  <= vprod_side_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        hprod_fy_r[s] <= tap_wgt_r[s].fy;
        hsum_fy_r[s]  <= hprod_fy_r[s];
      end
    end
  end

  for (genvar s = 0; s < NUM_SAMPLES; s++) begin : g_sample
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      slr_filt_bilinear u_bilinear (
          .i_clk (i_clk),
          .i_en  (advance_front),
          .i_tap (tap_r[s][l]),
          .i_fx  (tap_wgt_r[s].fx),
          .i_fy  (hsum_fy_r[s]),
          .o_filt(filt[s][l])
      );
    end
  end

  // Copy the colour matrix into flops beside its products, so a product
  // does not start at the register block.
  always_ff @(posedge i_clk) begin
    yuv_r <= i_glb.yuv;
  end

  // Hold the luma of a YUV layer until its chroma slot reaches the matrix. The
  // chroma slot is the next slot of its stream, but slots of other streams
  // may come between, so each stream keeps its own luma.
  assign filt_stream = filt_side_r.slot.be ? STREAM_W'(NUM_EYES) : STREAM_W'(filt_side_r.slot.eye);

  always_ff @(posedge i_clk) begin
    if (advance_front && filt_valid_r && filt_side_r.yuv_luma) begin
      for (int t = 0; t < STREAMS; t++) begin
        if (filt_stream == STREAM_W'(t)) begin
          for (int s = 0; s < NUM_SAMPLES; s++) begin
            luma_r[t][s] <= filt[s][LANE_COLOR];
          end
          luma_border_r[t] <= filt_side_r.smp_border;
        end
      end
    end
  end

  // Pick the samples of every channel of the group. A group slot converts
  // pixel j from sample j, a quad slot channel c of pixel p from sample
  // 3p + c, repeated in each quad of the group.
  always_comb begin
    for (int j = 0; j < GROUP_PIX; j++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (filt_side_r.slot.group) begin
          matrix_luma[NUM_CHAN*j+c] = luma_r[filt_stream][j];
          matrix_cb[NUM_CHAN*j+c]   = filt[j][LANE_COLOR];
          matrix_cr[NUM_CHAN*j+c]   = filt[j][LANE_ALPHA];
        end else begin
          matrix_luma[NUM_CHAN*j+c] = luma_r[filt_stream][NUM_CHAN*(j%NUM_PIX)+c];
          matrix_cb[NUM_CHAN*j+c]   = filt[NUM_CHAN*(j%NUM_PIX)+c][LANE_COLOR];
          matrix_cr[NUM_CHAN*j+c]   = filt[NUM_CHAN*(j%NUM_PIX)+c][LANE_ALPHA];
        end
      end
    end
  end

  // Convert every channel of the group in two stages, offsets then products.
  for (genvar j = 0; j < GROUP_PIX; j++) begin : g_pixel
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
      slr_filt_matrix u_matrix (
          .i_clk     (i_clk),
          .i_en      (advance_front),
          .i_luma    (matrix_luma[NUM_CHAN*j+c]),
          .i_cb      (matrix_cb[NUM_CHAN*j+c]),
          .i_cr      (matrix_cr[NUM_CHAN*j+c]),
          .i_y_offset(yuv_r.y_offset),
          .i_c_offset(yuv_r.c_offset),
          .i_coef    (yuv_r.coef[NUM_CHAN*c+:NUM_CHAN]),
          .o_color   (matrix_color[NUM_CHAN*j+c])
      );
    end
  end

  // carry the slot and its samples beside the matrix
  always_ff @(posedge i_clk) begin
    if (advance_front) begin
      diff_side_r <= filt_side_r;
      if (filt_side_r.yuv_chroma) begin
        diff_side_r.smp_border <= filt_side_r.smp_border | luma_border_r[filt_stream];
      end
      diff_filt_r <= filt;
      conv_side_r <= diff_side_r;
      conv_filt_r <= diff_filt_r;
    end
  end

  // final colour and alpha of every group channel, protection per pixel
  always_ff @(posedge i_clk) begin
    if (advance_front) begin
      layer_t color;
      color.mask = conv_side_r.slot.mask;
      for (int j = 0; j < GROUP_PIX; j++) begin
        for (int c = 0; c < NUM_CHAN; c++) begin
          fchan_t filt_color;
          fchan_t filt_alpha;
          logic   border;
          int     ch;

          ch = NUM_CHAN * j + c;
          if (conv_side_r.slot.group) begin
            filt_color = conv_filt_r[j][c];
            filt_alpha = conv_filt_r[j][LANE_ALPHA];
            border = conv_side_r.smp_border[j];
          end else begin
            filt_color = conv_filt_r[NUM_CHAN*(j%NUM_PIX)+c][LANE_COLOR];
            filt_alpha = conv_filt_r[NUM_CHAN*(j%NUM_PIX)+c][LANE_ALPHA];
            border = conv_side_r.smp_border[NUM_CHAN*(j%NUM_PIX)+c];
          end

          if (!conv_side_r.yuv_chroma) begin
            color.color[ch] = filt_color;
            color.alpha[ch] = filt_alpha;
          end else if (border) begin
            color.color[ch] = {conv_side_r.border[c], FRAC_W'(0)};
            color.alpha[ch] = {conv_side_r.border[CHAN_A], FRAC_W'(0)};
          end else begin
            color.color[ch] = matrix_color[ch];
            color.alpha[ch] = FCH_MAX;
          end
        end
      end
      rec_r.side  <= conv_side_r;
      rec_r.layer <= color;
      for (int j = 0; j < GROUP_PIX; j++) begin
        logic nonzero;
        nonzero = 1'b0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          nonzero |= (color.color[NUM_CHAN*j+c] != '0) || (color.alpha[NUM_CHAN*j+c] != '0);
        end
        rec_r.protect[j] <= conv_side_r.slot.mask[j]
                          && ((conv_side_r.contrib && conv_side_r.protect && nonzero)
                              || conv_side_r.be_protect);
      end
    end
  end

  // Collect the layers of a group by layer number, in the collector of its
  // stream (eye 0, eye 1, best effort). The first slot of a group clears
  // the masks that the previous group of the stream left.
  assign rec_stream = rec_r.side.slot.be ? STREAM_W'(NUM_EYES) : STREAM_W'(rec_r.side.slot.eye);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coll_done_r <= 1'b0;
      coll_stream_r <= '0;
      coll_mask_r <= '0;
    end else if (advance_front) begin
      coll_done_r <= rec_valid_r && rec_r.side.slot.last;
      coll_stream_r <= rec_stream;
      for (int t = 0; t < STREAMS; t++) begin
        if (rec_valid_r && (rec_stream == STREAM_W'(t))) begin
          for (int l = 0; l < NUM_LAYERS; l++) begin
            logic [GROUP_PIX-1:0] kept;
            kept = rec_r.side.slot.first ? '0 : coll_mask_r[t][l];
            if (rec_r.side.contrib && (2'(l) == rec_r.side.slot.layer)) begin
              coll_mask_r[t][l] <= kept | rec_r.layer.mask;
            end else begin
              coll_mask_r[t][l] <= kept;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_front && rec_valid_r) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_t slot;
      /* verilator lint_on UNUSEDSIGNAL */
      slot = rec_r.side.slot;

      // write the collector of the slot's stream
      for (int t = 0; t < STREAMS; t++) begin
        if (rec_stream == STREAM_W'(t)) begin
          for (int l = 0; l < NUM_LAYERS; l++) begin
            if (rec_r.side.contrib && (2'(l) == slot.layer)) begin
              for (int j = 0; j < GROUP_PIX; j++) begin
                if (slot.mask[j]) begin
                  coll_color_r[t][l][NUM_CHAN*j+:NUM_CHAN] <=
                      rec_r.layer.color[NUM_CHAN*j+:NUM_CHAN];
                  coll_alpha_r[t][l][NUM_CHAN*j+:NUM_CHAN] <=
                      rec_r.layer.alpha[NUM_CHAN*j+:NUM_CHAN];
                end
              end
            end
          end

          coll_hdr_r[t].be <= slot.be;
          coll_hdr_r[t].eye <= slot.eye;
          coll_hdr_r[t].x <= slot.x;
          coll_hdr_r[t].y <= slot.y;
          coll_hdr_r[t].ctx <= slot.ctx;
          coll_hdr_r[t].tag <= slot.tag;
          coll_hdr_r[t].scale <= slot.scale;
          coll_hdr_r[t].live_quads <= slot.live_quads;
          if (slot.first) begin
            coll_protect_r[t] <= rec_r.protect;
            {coll_hdr_r[t].sof, coll_hdr_r[t].eol, coll_hdr_r[t].eof} <=
                {slot.sof, slot.eol, slot.eof};
            coll_hdr_r[t].skip <= slot.skip;
          end else begin
            coll_protect_r[t] <= coll_protect_r[t] | rec_r.protect;
            {coll_hdr_r[t].sof, coll_hdr_r[t].eol, coll_hdr_r[t].eof} <=
                {coll_hdr_r[t].sof, coll_hdr_r[t].eol, coll_hdr_r[t].eof}
                | {slot.sof, slot.eol, slot.eof};
          end
        end
      end
    end
  end

  // Queue the live quads of a finished group and send one per clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      queue_wr_r <= '0;
      queue_rd_r <= '0;
    end else begin
      queue_count_r <= queue_count_r - QUEUE_CNT_W'(emit) + (queue_load ? live_count : '0);
      if (queue_load) begin
        queue_wr_r <= wrap(QUEUE_SUM_W'(queue_wr_r) + QUEUE_SUM_W'(live_count));
      end
      if (emit) begin
        queue_rd_r <= wrap(QUEUE_SUM_W'(queue_rd_r) + 1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_load) begin
      for (int e = 0; e < QUEUE_QUADS; e++) begin
        logic [QUEUE_CNT_W-1:0] rank;
        logic [     QUAD_W-1:0] quad;
        rank = wrap(QUEUE_SUM_W'(e) + QUEUE_SUM_W'(QUEUE_QUADS) - QUEUE_SUM_W'(queue_wr_r));
        quad = live_quad[rank[QUAD_W-1:0]];
        if (rank < live_count) begin
          queue_r[e].hdr.be <= done_hdr.be;
          queue_r[e].hdr.eye <= done_hdr.eye;
          queue_r[e].hdr.x <= done_hdr.x + COORD_W'({quad, 1'b0});
          queue_r[e].hdr.y <= done_hdr.y;
          queue_r[e].hdr.ctx <= done_hdr.ctx;
          queue_r[e].hdr.tag <= done_hdr.tag;
          queue_r[e].hdr.scale <= done_hdr.scale;
          queue_r[e].hdr.sof <= done_hdr.sof && (rank == '0);
          queue_r[e].hdr.eol <= done_hdr.eol && (rank == live_count - 1'b1);
          queue_r[e].hdr.eof <= done_hdr.eof && (rank == live_count - 1'b1);
          queue_r[e].hdr.skip <= (rank == '0) ? done_hdr.skip : '0;
          queue_r[e].protect <= coll_protect_r[coll_stream_r][NUM_PIX*quad+:NUM_PIX];
          for (int l = 0; l < NUM_LAYERS; l++) begin
            queue_r[e].layer[l].mask  <= coll_mask_r[coll_stream_r][l][NUM_PIX*quad+:NUM_PIX];
            queue_r[e].layer[l].color <= coll_color_r[coll_stream_r][l][NUM_SAMPLES*quad+:NUM_SAMPLES];
            queue_r[e].layer[l].alpha <= coll_alpha_r[coll_stream_r][l][NUM_SAMPLES*quad+:NUM_SAMPLES];
          end
        end
      end
    end
  end

  // start the quad from the background colour
  always_ff @(posedge i_clk) begin
    if (advance) begin
      queue_hdr_t               slot;
      logic       [COORD_W-1:0] dst_width;
      logic       [COORD_W-1:0] dst_height;
      logic       [COORD_W-1:0] col_odd;
      logic       [COORD_W-1:0] row_odd;

      slot = head.hdr;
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
      comp_r[0].hdr.sof <= slot.sof;
      comp_r[0].hdr.eol <= slot.eol;
      comp_r[0].hdr.eof <= slot.eof;
      comp_r[0].hdr.skip <= slot.skip;
      comp_r[0].protect <= head.protect;
      for (int p = 0; p < NUM_PIX; p++) begin
        for (int c = 0; c < NUM_CHAN; c++) begin
          start_dst_r[NUM_CHAN*p+c] <= {i_glb.bg_color[slot.eye][CH_W*c+:CH_W], FRAC_W'(0)};
        end
      end
    end
  end

  // carry the quad fields beside the blends
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int stage = 1; stage <= COMP_STAGES; stage++) begin
        comp_r[stage] <= comp_r[stage-1];
      end
    end
  end

  // Blend one layer per four stages: two partial products of (16368 - a) d,
  // their sum with the rounding of q and the bias of 512, the rounding shift,
  // then the add with its clamp. Each layer's operands run beside the
  // composite up to the first stage of its blend.
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    localparam int DEPTH = BLEND_STEPS * l + 1;

    blend_layer_t [DEPTH-1:0] pipe_r;
    fchan_t [NUM_SAMPLES-1:0] under;

    always_ff @(posedge i_clk) begin
      if (advance) begin
        pipe_r[0] <= blend_layer(head.layer[l]);
        for (int k = 1; k < DEPTH; k++) begin
          pipe_r[k] <= pipe_r[k-1];
        end
      end
    end

    if (l == 0) begin : g_first
      assign under = start_dst_r;
    end else begin : g_next
      assign under = blend_dst[l-1];
    end

    for (genvar s = 0; s < NUM_SAMPLES; s++) begin : g_blend
      slr_filt_blend u_blend (
          .i_clk   (i_clk),
          .i_en    (advance),
          .i_dst   (under[s]),
          .i_transp(pipe_r[DEPTH-1].transp[s]),
          .i_color (pipe_r[DEPTH-1].color[s]),
          .i_write (pipe_r[DEPTH-1].valid && pipe_r[DEPTH-1].mask[s/NUM_CHAN]),
          .o_dst   (blend_dst[l][s])
      );
    end
  end

  // pass the composite with its fraction bits
  always_comb begin
    comp_out.hdr = comp_r[COMP_STAGES].hdr;
    comp_out.protect = comp_r[COMP_STAGES].protect;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        comp_out.pix[p][FCH_W*c+:FCH_W] = blend_dst[NUM_LAYERS-1][NUM_CHAN*p+c];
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

  // round writeback pixels to 10 bits ahead of their buffer
  always_comb begin
    be_quad.ctx = comp_out.hdr.ctx;
    be_quad.tag = comp_out.hdr.tag;
    be_quad.x = comp_out.hdr.x;
    be_quad.y = comp_out.hdr.y;
    be_quad.mask = comp_out.hdr.mask;

    for (int p = 0; p < NUM_PIX; p++) begin
      be_quad.pix[p] = {CH_MAX, PIX_W'(0)};
      for (int c = 0; c < NUM_CHAN; c++) begin
        logic [FCH_W:0] rounded;
        rounded = {1'b0, comp_out.pix[p][FCH_W*c+:FCH_W]} + (FCH_W + 1)'(1 << (FRAC_W - 1));
        be_quad.pix[p][CH_W*c+:CH_W] = rounded[FCH_W] ? CH_MAX : rounded[FRAC_W+:CH_W];
      end
    end
    be_quad.protect = comp_out.protect;
    be_quad.eof = comp_out.hdr.eof;
  end

  // writeback output buffer
  slr_skid #(
      .WIDTH($bits(be_quad_t))
  ) u_be_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(comp_valid_r[COMP_STAGES] && comp_r[COMP_STAGES].hdr.be),
      .o_ready(be_skid_ready),
      .i_data (be_quad),
      .o_valid(o_be_valid),
      .i_ready(i_be_ready),
      .o_data (o_be)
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
    o_rt.skip = rt_skid_out.hdr.skip;
  end

`ifndef SYNTHESIS
  logic  filt_in_range;
  logic  dst_in_range;
  // read only by the plane order property
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t [STREAMS-1:0] prev_slot_r;
  slot_t prev_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // last slot of each stream taken into the tap stage
  always_ff @(posedge i_clk) begin
    if (advance_front && in_valid_r) begin
      prev_slot_r[in_stream] <= in_r.slot;
    end
  end

  assign prev_slot = prev_slot_r[in_stream];

  always_comb begin
    filt_in_range = 1'b1;
    dst_in_range  = 1'b1;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        filt_in_range &= (filt[s][l] <= FCH_MAX);
      end
      dst_in_range &= (blend_dst[NUM_LAYERS-1][s] <= FCH_MAX);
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
  a_be_buffer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (comp_valid_r[COMP_STAGES] && comp_r[COMP_STAGES].hdr.be) |-> be_skid_ready);
  a_live_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (coll_done_r && advance) |-> (done_hdr.live_quads != '0));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_load |-> ((QUEUE_SUM_W'(queue_count_r) - QUEUE_SUM_W'(emit) + QUEUE_SUM_W'(live_count))
                    <= QUEUE_SUM_W'(QUEUE_QUADS)));
  a_quad_slot_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_valid_r && !rec_r.side.slot.group) |->
      ((rec_r.side.slot.mask & ~(GROUP_PIX'(4'hf) << (NUM_PIX * rec_r.side.slot.quad))) == '0));
  a_chroma_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_valid_r && rec_r.side.yuv_chroma) |-> !rec_r.side.slot.first);
  a_chroma_follows_own_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (advance_front && in_valid_r && in_r.slot.plane && !in_r.slot.bg) |->
      (!prev_slot.plane && (prev_slot.eye == in_r.slot.eye)
       && (prev_slot.layer == in_r.slot.layer) && (prev_slot.x == in_r.slot.x)
       && (prev_slot.y == in_r.slot.y) && (prev_slot.group == in_r.slot.group)
       && (prev_slot.quad == in_r.slot.quad)));
`endif

endmodule
