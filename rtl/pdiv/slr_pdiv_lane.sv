// Perspective divide of one sample

module slr_pdiv_lane
  import slr_pkg::*;
  import slr_pdiv_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_advance_nxt,
    input  logic               i_div_valid,
    input  logic signed [31:0] i_w_thresh,
    input  triple_t            i_trip,
    output uv_t                o_uv,
    output logic               o_advance
);

  localparam logic signed [WF_W-1:0] W_MIN = WF_W'(1 << LEAD_MIN);

  // carry stage 0 finds the leading one, stage 1 holds the divisor
  localparam int CARRY_LAST = DIV_STAGES + 1;

  logic                                advance_r;
  triple_t                             trip_r;
  carry_t             [CARRY_LAST:0]   carry_r;
  logic               [    WF_W-2:0]   w_r;
  logic               [ RECIP_W-1:0]   divisor_r;
  logic               [ RECIP_W-1:0]   recip;
  mul_smp_t                            mul_r;
  pair_smp_t                           pair_r;
  prod_smp_t                           prod_r;
  uv_t                                 uv_r;

  // Each lane keeps its own copy of the stage enable, loaded one cycle
  // ahead, so no single net drives the enables of all twelve samples.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b1;
    end else begin
      advance_r <= i_advance_nxt;
    end
  end

  assign o_advance = advance_r;

  // capture the triple
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      trip_r <= i_trip;
    end
  end

  // border decision and leading one of W
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      logic signed [   WF_W-1:0] w;
      logic signed [   WF_W-1:0] thresh;
      logic        [SHIFT_W-1:0] lead;

      w = trip_r.w;
      thresh = WF_W'(i_w_thresh) <<< 26;

      // find the leading one among bits 57:16
      lead = SHIFT_W'(LEAD_MIN);
      for (int b = LEAD_MIN + 1; b <= LEAD_MAX; b++) begin
        if (w[b]) lead = SHIFT_W'(b);
      end

      carry_r[0].xt <= trip_r.x;
      carry_r[0].yt <= trip_r.y;
      carry_r[0].shift <= lead - SHIFT_W'(LEAD_MIN);
      carry_r[0].border <= (w <= thresh) || (w < W_MIN);
      w_r <= w[WF_W-2:0];
    end
  end

  // normalize W so that its leading one is bit 23
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      // Only the top 24 bits of the left-aligned W form the divisor.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [WF_W-2:0] aligned;
      /* verilator lint_on UNUSEDSIGNAL */
      aligned = w_r << (SHIFT_W'(LEAD_MAX - LEAD_MIN) - carry_r[0].shift);

      // keep the divider normalized on border samples
      divisor_r <= carry_r[0].border ? RECIP_W'(1 << (RECIP_W - 1)) : aligned[WF_W-2-:RECIP_W];
    end
  end

  // carry the numerators past the divider
  for (genvar stage = 1; stage <= CARRY_LAST; stage++) begin : g_carry
    always_ff @(posedge i_clk) begin
      if (advance_r) begin
        carry_r[stage] <= carry_r[stage-1];
      end
    end
  end

  slr_pdiv_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance_r),
      .i_valid   (i_div_valid),
      .i_divisor (divisor_r),
      .o_quotient(recip)
  );

  // partial products of Xt r and Yt r
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      mul_r.u <= split_mul(carry_r[CARRY_LAST].xt, recip);
      mul_r.v <= split_mul(carry_r[CARRY_LAST].yt, recip);
      mul_r.shift <= carry_r[CARRY_LAST].shift;
      mul_r.border <= carry_r[CARRY_LAST].border;
    end
  end

  // sum the partial products in two stages, the second with the rounding term
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      pair_r.u <= join_pairs(mul_r.u);
      pair_r.v <= join_pairs(mul_r.v);
      pair_r.shift <= mul_r.shift;
      pair_r.border <= mul_r.border;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      prod_r.u <= join_parts(pair_r.u, pair_r.shift);
      prod_r.v <= join_parts(pair_r.v, pair_r.shift);
      prod_r.shift <= pair_r.shift;
      prod_r.border <= pair_r.border;
    end
  end

  // scale to texel coordinates and saturate
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      uv_r.border <= prod_r.border;
      uv_r.u <= prod_r.border ? '0 : shift_sat(prod_r.u, prod_r.shift);
      uv_r.v <= prod_r.border ? '0 : shift_sat(prod_r.v, prod_r.shift);
    end
  end

  assign o_uv = uv_r;

endmodule
