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
  localparam logic signed [SU_W-1:0] HALF_TEXEL = SU_W'(1 << (UV_FRAC - 1));
  localparam logic signed [SU_W-1:0] NO_SHIFT = '0;
  localparam logic signed [IDX_W-1:0] ONE_TEXEL = 1;
  localparam int MID_QUAD_PIX = NUM_PIX;
  localparam int MOVE_W = UV_W + 3;
  localparam logic signed [MOVE_W-1:0] MOVE_HALF = MOVE_W'(1 << (UV_FRAC - 1));

  logic                    in_valid_r;
  pdiv_out_t               in_r;
  logic signed [MOVE_W-1:0] step_u_r;
  logic signed [MOVE_W-1:0] step_v_r;
  logic signed [MOVE_W-1:0] step_u_nxt;
  logic signed [MOVE_W-1:0] step_v_nxt;
  logic signed [MOVE_W-1:0] move_base_u;
  logic signed [MOVE_W-1:0] move_base_v;
  // The binding also holds fields for the filter and the mesh.
  /* verilator lint_off UNUSEDSIGNAL */
  bind_t                   layer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    yuv;
  logic                    chroma;
  logic                    skip;
  logic    [NUM_SAMPLES-1:0] covered;

  logic      [LSIZE_W-1:0] plane_w;
  logic      [LSIZE_W-1:0] plane_h;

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

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      in_r <= i_in;
      step_u_r <= step_u_nxt;
      step_v_r <= step_v_nxt;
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

  // select the layer and the plane size
  assign layer = i_bind[in_r.slot.eye][in_r.slot.bind_bank][in_r.slot.layer];
  assign yuv = (layer.fmt == FMT_YUV420);
  assign chroma = yuv && in_r.slot.plane;
  assign plane_w = chroma ? LSIZE_W'(((LSIZE_W + 1)'(layer.width) + 1'b1) >> 1) : layer.width;
  assign plane_h = chroma ? LSIZE_W'(((LSIZE_W + 1)'(layer.height) + 1'b1) >> 1) : layer.height;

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
    logic signed [ SU_W-1:0] u_full;
    logic signed [ SU_W-1:0] v_full;
    logic signed [ SU_W-1:0] su;
    logic signed [ SU_W-1:0] sv;
    logic signed [IDX_W-1:0] i0;
    logic signed [IDX_W-1:0] j0;
    logic signed [IDX_W-1:0] ti;
    logic signed [IDX_W-1:0] tj;
    logic                    out_of_range;
    logic                    sample_border;
    logic                    tap_out;

    for (int s = 0; s < NUM_SAMPLES; s++) begin
      u_full = SU_W'(in_r.uv[s].u);
      v_full = SU_W'(in_r.uv[s].v);

      // check the luma position of a YUV sample
      out_of_range = (u_full < 0) || (v_full < 0) ||
          (u_full > $signed(SU_W'({layer.width, UV_FRAC'(0)}))) ||
          (v_full > $signed(SU_W'({layer.height, UV_FRAC'(0)})));
      sample_border = in_r.uv[s].border || (yuv && out_of_range);

      // move to the chroma grid with siting
      if (chroma) begin
        u_full = (u_full + (i_glb.yuv.site_x ? HALF_TEXEL : NO_SHIFT)) >>> 1;
        v_full = (v_full + (i_glb.yuv.site_y ? HALF_TEXEL : NO_SHIFT)) >>> 1;
      end

      su = u_full - HALF_TEXEL;
      sv = v_full - HALF_TEXEL;
      i0 = IDX_W'(su >>> UV_FRAC);
      j0 = IDX_W'(sv >>> UV_FRAC);

      o_info[s].fx = su[WEIGHT_W-1:0];
      o_info[s].fy = sv[WEIGHT_W-1:0];
      o_info[s].border = sample_border;

      for (int k = 0; k < NUM_TAPS; k++) begin
        ti = k[0] ? i0 + ONE_TEXEL : i0;
        tj = k[1] ? j0 + ONE_TEXEL : j0;
        tap_out = (ti < 0) || (tj < 0) || (ti >= $signed(IDX_W'(plane_w))) ||
            (tj >= $signed(IDX_W'(plane_h)));

        // clamp YUV taps to the plane
        if (yuv) begin
          if (ti < 0) begin
            ti = '0;
          end else if (ti >= $signed(IDX_W'(plane_w))) begin
            ti = $signed(IDX_W'(plane_w) - 1'b1);
          end
          if (tj < 0) begin
            tj = '0;
          end else if (tj >= $signed(IDX_W'(plane_h))) begin
            tj = $signed(IDX_W'(plane_h) - 1'b1);
          end
        end

        o_info[s].outside[k] = !yuv && tap_out;
        o_tap[NUM_TAPS*s+k].need = !skip && covered[s] && !sample_border && (yuv || !tap_out);
        o_tap[NUM_TAPS*s+k].i = TEXCOORD_W'($unsigned(ti));
        o_tap[NUM_TAPS*s+k].j = TEXCOORD_W'($unsigned(tj));
      end
    end
  end

  // pass on the layer facts
  always_comb begin
    o_ctx.luma = yuv && !chroma;
    o_ctx.ctx = in_r.slot.ctx;
    o_ctx.surface = layer.surface;
    o_ctx.plane = chroma;
    o_ctx.plane_height = plane_h;
  end

  // Move every sample by the exact step and find its first tap. The chroma
  // siting, the half-texel offset and the halving fold into one constant and
  // one shift, so the move is a single three-input add.
  assign move_base_u = chroma ? ((i_glb.yuv.site_x ? MOVE_HALF : '0) - (MOVE_HALF <<< 1)) : -MOVE_HALF;
  assign move_base_v = chroma ? ((i_glb.yuv.site_y ? MOVE_HALF : '0) - (MOVE_HALF <<< 1)) : -MOVE_HALF;

  always_comb begin
    logic signed [MOVE_W-1:0] moved_u;
    logic signed [MOVE_W-1:0] moved_v;

    for (int s = 0; s < NUM_SAMPLES; s++) begin
      moved_u = MOVE_W'(in_r.uv[s].u) + step_u_r + move_base_u;
      moved_v = MOVE_W'(in_r.uv[s].v) + step_v_r + move_base_v;
      o_next[s].i = NEXT_W'(moved_u >>> (chroma ? UV_FRAC + 1 : UV_FRAC));
      o_next[s].j = NEXT_W'(moved_v >>> (chroma ? UV_FRAC + 1 : UV_FRAC));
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
