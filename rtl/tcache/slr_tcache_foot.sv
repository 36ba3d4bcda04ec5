// Texel cache footprint stage

module slr_tcache_foot
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Only some fields of the shared configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                    i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bind_set_t                   i_bind,
    input  logic      [    NUM_CTX-1:0] i_ctx_stop,
    input  logic                        i_valid,
    output logic                        o_ready,
    input  pdiv_out_t                   i_in,
    output logic                        o_valid,
    input  logic                        i_ready,
    output slot_t                       o_slot,
    output tap_info_t [NUM_SAMPLES-1:0] o_info,
    output tap_t      [ NUM_TEXELS-1:0] o_tap,
    output slot_ctx_t                   o_ctx,
    output next_tap_t [NUM_SAMPLES-1:0] o_next
);

  localparam int SU_W = UV_W + 2;
  localparam int IDX_W = SU_W - UV_FRAC;
  localparam logic signed [IDX_W-1:0] ONE_TEXEL = 1;
  localparam int MID_QUAD_PIX = NUM_PIX;
  localparam int MOVE_W = UV_W + 3;
  localparam logic signed [MOVE_W-1:0] MOVE_HALF = MOVE_W'(1 << (UV_FRAC - 1));

  logic                          in_valid_r;
  pdiv_out_t                     in_r;
  logic signed [     MOVE_W-1:0] step_u_r;
  logic signed [     MOVE_W-1:0] step_v_r;
  logic signed [     MOVE_W-1:0] step_u_nxt;
  logic signed [     MOVE_W-1:0] step_v_nxt;
  // The binding also holds fields for the filter and the mesh.
  /* verilator lint_off UNUSEDSIGNAL */
  bind_t                         in_layer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          in_yuv;
  logic                          in_chroma;
  logic        [    LSIZE_W-1:0] in_plane_w;
  logic        [    LSIZE_W-1:0] in_plane_h;
  logic signed [     MOVE_W-1:0] in_base_u;
  logic signed [     MOVE_W-1:0] in_base_v;

  // layer facts taken with the slot
  logic                          yuv_r;
  logic                          chroma_r;
  logic        [    LSIZE_W-1:0] width_r;
  logic        [    LSIZE_W-1:0] height_r;
  logic        [    LSIZE_W-1:0] plane_h_r;
  logic signed [      IDX_W-1:0] plane_w_r;
  logic signed [      IDX_W-1:0] last_i_r;
  logic signed [      IDX_W-1:0] last_j_r;
  logic        [            7:0] surface_r;
  logic signed [     MOVE_W-1:0] move_base_u_r;
  logic signed [     MOVE_W-1:0] move_base_v_r;

  logic                          skip;
  logic        [NUM_SAMPLES-1:0] covered;

  // register the input
  assign o_ready = (!in_valid_r || i_ready) && i_rst_n;
  assign o_valid = in_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (o_ready) begin
      in_valid_r <= i_valid;
    end
  end

  // Take the layer facts with the slot, to keep the binding select off the
  // tap path. A slot's binding bank holds still from its issue to its
  // retire, so the slot leaves with the binding it would read later.
  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      in_r <= i_in;
      step_u_r <= step_u_nxt;
      step_v_r <= step_v_nxt;
      yuv_r <= in_yuv;
      chroma_r <= in_chroma;
      width_r <= in_layer.width;
      height_r <= in_layer.height;
      plane_h_r <= in_plane_h;
      plane_w_r <= $signed(IDX_W'(in_plane_w));
      last_i_r <= $signed(IDX_W'(in_plane_w) - 1'b1);
      last_j_r <= $signed(IDX_W'(in_plane_h) - 1'b1);
      surface_r <= in_layer.surface;
      move_base_u_r <= in_base_u;
      move_base_v_r <= in_base_v;
    end
  end

  // Measure the step of two rows from pixel 0 to pixel 2, in green for a
  // quad slot and in the middle quad for a group slot. Every pixel of a
  // group has a position, covered or not, so the middle quad always serves.
  // The step is taken ahead of the input register to keep its subtract off
  // the path of the moved samples.
  always_comb begin
    if (i_in.slot.group) begin
      step_u_nxt = MOVE_W'(i_in.uv[MID_QUAD_PIX+2].u) - MOVE_W'(i_in.uv[MID_QUAD_PIX].u);
      step_v_nxt = MOVE_W'(i_in.uv[MID_QUAD_PIX+2].v) - MOVE_W'(i_in.uv[MID_QUAD_PIX].v);
    end else begin
      step_u_nxt = MOVE_W'(i_in.uv[7].u) - MOVE_W'(i_in.uv[1].u);
      step_v_nxt = MOVE_W'(i_in.uv[7].v) - MOVE_W'(i_in.uv[1].v);
    end
    step_u_nxt = step_u_nxt <<< 1;
    step_v_nxt = step_v_nxt <<< 1;
  end

  // select the layer and the plane size of the incoming slot
  assign in_layer = i_bind[i_in.slot.eye][i_in.slot.bind_bank][i_in.slot.layer];
  assign in_yuv = (in_layer.fmt == FMT_YUV420);
  assign in_chroma = in_yuv && i_in.slot.plane;
  assign in_plane_w = in_chroma ? LSIZE_W'(((LSIZE_W + 1)'(in_layer.width) + 1'b1) >> 1)
      : in_layer.width;
  assign in_plane_h = in_chroma ? LSIZE_W'(((LSIZE_W + 1)'(in_layer.height) + 1'b1) >> 1)
      : in_layer.height;

  // The chroma siting, the half-texel offset and the halving fold into one
  // constant and one shift, so a sample and its move each take one add.
  assign in_base_u = in_chroma ? ((i_glb.yuv.site_x ? MOVE_HALF : '0) - (MOVE_HALF <<< 1))
      : -MOVE_HALF;
  assign in_base_v = in_chroma ? ((i_glb.yuv.site_y ? MOVE_HALF : '0) - (MOVE_HALF <<< 1))
      : -MOVE_HALF;

  // A stopped context fetches nothing and leaves as fill.
  assign skip = in_r.slot.bg || in_r.slot.fill || i_ctx_stop[in_r.slot.ctx];

  always_comb begin
    o_slot = in_r.slot;
    o_slot.released = in_r.slot.released || (!in_r.slot.bg && !in_r.slot.fill && i_ctx_stop[in_r.slot.ctx]);
  end

  // map the coverage mask to samples
  always_comb begin
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      if (in_r.slot.group) begin
        covered[s] = in_r.slot.mask[s];
      end else begin
        covered[s] = in_r.slot.mask[NUM_PIX*int'(in_r.slot.quad)+s/NUM_CHAN];
      end
    end
  end

  // find the four taps of every sample
  always_comb begin
    logic signed [      SU_W-1:0] u_full;
    logic signed [      SU_W-1:0] v_full;
    logic signed [      SU_W-1:0] su;
    logic signed [      SU_W-1:0] sv;
    logic signed [     IDX_W-1:0] i0;
    logic signed [     IDX_W-1:0] j0;
    logic        [TEXCOORD_W-1:0] ti;
    logic        [TEXCOORD_W-1:0] tj;
    logic                         out_of_range;
    logic                         sample_border;
    logic                         below_i;
    logic                         below_j;
    logic                         above_i;
    logic                         above_j;
    logic                         tap_out;

    for (int s = 0; s < NUM_SAMPLES; s++) begin
      u_full = SU_W'(in_r.uv[s].u);
      v_full = SU_W'(in_r.uv[s].v);

      // check the luma position of a YUV sample
      out_of_range = (u_full < 0) || (v_full < 0) ||
          (u_full > $signed(SU_W'({width_r, UV_FRAC'(0)}))) ||
          (v_full > $signed(SU_W'({height_r, UV_FRAC'(0)})));
      sample_border = in_r.uv[s].border || (yuv_r && out_of_range);

      // move to the chroma grid with siting and take the half texel off
      su = (u_full + SU_W'(move_base_u_r)) >>> (chroma_r ? 1 : 0);
      sv = (v_full + SU_W'(move_base_v_r)) >>> (chroma_r ? 1 : 0);
      i0 = IDX_W'(su >>> UV_FRAC);
      j0 = IDX_W'(sv >>> UV_FRAC);

      o_info[s].fx = su[WEIGHT_W-1:0];
      o_info[s].fy = sv[WEIGHT_W-1:0];
      o_info[s].border = sample_border;

      // Compare the first tap with the plane edges moved in by the step to
      // the tap, so that no increment sits ahead of the compare.
      for (int k = 0; k < NUM_TAPS; k++) begin
        below_i = k[0] ? (i0 < -ONE_TEXEL) : (i0 < 0);
        below_j = k[1] ? (j0 < -ONE_TEXEL) : (j0 < 0);
        above_i = k[0] ? (i0 >= last_i_r) : (i0 >= plane_w_r);
        above_j = k[1] ? (j0 >= last_j_r) : (j0 >= $signed(IDX_W'(plane_h_r)));
        tap_out = below_i || below_j || above_i || above_j;
        ti = TEXCOORD_W'(k[0] ? i0 + ONE_TEXEL : i0);
        tj = TEXCOORD_W'(k[1] ? j0 + ONE_TEXEL : j0);

        // clamp YUV taps to the plane
        if (yuv_r) begin
          if (below_i) begin
            ti = '0;
          end else if (above_i) begin
            ti = TEXCOORD_W'(last_i_r);
          end
          if (below_j) begin
            tj = '0;
          end else if (above_j) begin
            tj = TEXCOORD_W'(last_j_r);
          end
        end

        o_info[s].outside[k] = !yuv_r && tap_out;
        o_tap[NUM_TAPS*s+k].need = !skip && covered[s] && !sample_border && (yuv_r || !tap_out);
        o_tap[NUM_TAPS*s+k].i = ti;
        o_tap[NUM_TAPS*s+k].j = tj;
      end
    end
  end

  // pass on the layer facts
  always_comb begin
    o_ctx.luma = yuv_r && !chroma_r;
    o_ctx.ctx = in_r.slot.ctx;
    o_ctx.surface = surface_r;
    o_ctx.plane = chroma_r;
    o_ctx.plane_height = plane_h_r;
  end

  // move every sample by the exact step and find its first tap
  always_comb begin
    logic signed [MOVE_W-1:0] moved_u;
    logic signed [MOVE_W-1:0] moved_v;

    for (int s = 0; s < NUM_SAMPLES; s++) begin
      moved_u = MOVE_W'(in_r.uv[s].u) + step_u_r + move_base_u_r;
      moved_v = MOVE_W'(in_r.uv[s].v) + step_v_r + move_base_v_r;
      o_next[s].i = NEXT_W'(moved_u >>> (chroma_r ? UV_FRAC + 1 : UV_FRAC));
      o_next[s].j = NEXT_W'(moved_v >>> (chroma_r ? UV_FRAC + 1 : UV_FRAC));
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      in_r
  )));
`endif

endmodule
