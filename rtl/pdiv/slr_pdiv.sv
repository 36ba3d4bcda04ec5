// Perspective divide

module slr_pdiv
  import slr_pkg::*;
  import slr_pdiv_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic signed [31:0] i_w_thresh,
    input  logic               i_in_valid,
    output logic               o_in_ready,
    input  xform_out_t         i_in,
    output logic               o_out_valid,
    input  logic               i_out_ready,
    output pdiv_out_t          o_out
);

  localparam logic signed [WF_W-1:0] W_MIN = WF_W'(1 << LEAD_MIN);

  // carry stage 0 finds the leading one, stage 1 holds the divisor
  localparam int CARRY_LAST = DIV_STAGES + 1;

  logic                                       advance;
  logic                                       skid_ready;

  logic                                       in_valid_r;
  xform_out_t                                 in_r;

  logic        [   CARRY_LAST:0]              carry_valid_r;
  carry_slot_t [CARRY_LAST:0]                 carry_r;
  logic        [NUM_SAMPLES-1:0][   WF_W-2:0] w_r;
  logic        [NUM_SAMPLES-1:0][RECIP_W-1:0] divisor_r;
  logic        [NUM_SAMPLES-1:0][RECIP_W-1:0] recip;

  logic                                       mul_valid_r;
  slot_t                                      mul_slot_r;
  mul_smp_t    [NUM_SAMPLES-1:0]              mul_r;

  logic                                       pair_valid_r;
  slot_t                                      pair_slot_r;
  pair_smp_t   [NUM_SAMPLES-1:0]              pair_r;

  logic                                       prod_valid_r;
  slot_t                                      prod_slot_r;
  prod_smp_t   [NUM_SAMPLES-1:0]              prod_r;

  logic                                       out_valid_r;
  pdiv_out_t                                  out_r;

  // The skid ready comes from a flop, so every stage enable is a short path.
  assign advance = !out_valid_r || skid_ready;
  assign o_in_ready = advance && i_rst_n;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      carry_valid_r <= '0;
      mul_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      prod_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (advance) begin
      in_valid_r <= i_in_valid;
      carry_valid_r <= {carry_valid_r[CARRY_LAST-1:0], in_valid_r};
      mul_valid_r <= carry_valid_r[CARRY_LAST];
      pair_valid_r <= mul_valid_r;
      prod_valid_r <= pair_valid_r;
      out_valid_r <= prod_valid_r;
    end
  end

  // capture input
  always_ff @(posedge i_clk) begin
    if (advance) begin
      in_r <= i_in;
    end
  end

  // border decision and leading one of W
  always_ff @(posedge i_clk) begin
    if (advance) begin
      carry_r[0].slot <= in_r.slot;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        logic signed [   WF_W-1:0] w;
        logic signed [   WF_W-1:0] thresh;
        logic        [SHIFT_W-1:0] lead;

        w = in_r.trip[s].w;
        thresh = WF_W'(i_w_thresh) <<< 26;

        // find the leading one among bits 57:16
        lead = SHIFT_W'(LEAD_MIN);
        for (int b = LEAD_MIN + 1; b <= LEAD_MAX; b++) begin
          if (w[b]) lead = SHIFT_W'(b);
        end

        carry_r[0].smp[s].xt <= in_r.trip[s].x;
        carry_r[0].smp[s].yt <= in_r.trip[s].y;
        carry_r[0].smp[s].shift <= lead - SHIFT_W'(LEAD_MIN);
        carry_r[0].smp[s].border <= (w <= thresh) || (w < W_MIN);
        w_r[s] <= w[WF_W-2:0];
      end
    end
  end

  // normalize W so that its leading one is bit 23
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        // Only the top 24 bits of the left-aligned W form the divisor.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [WF_W-2:0] aligned;
        /* verilator lint_on UNUSEDSIGNAL */
        aligned = w_r[s] << (SHIFT_W'(LEAD_MAX - LEAD_MIN) - carry_r[0].smp[s].shift);

        // keep the divider normalized on border samples
        divisor_r[s] <= carry_r[0].smp[s].border ? RECIP_W'(1 << (RECIP_W - 1))
                                                 : aligned[WF_W-2-:RECIP_W];
      end
    end
  end

  // carry the slot and numerators past the divider
  for (genvar stage = 1; stage <= CARRY_LAST; stage++) begin : g_carry
    always_ff @(posedge i_clk) begin
      if (advance) begin
        carry_r[stage] <= carry_r[stage-1];
      end
    end
  end

  for (genvar s = 0; s < NUM_SAMPLES; s++) begin : g_div
    slr_pdiv_div u_div (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (advance),
        .i_valid   (carry_valid_r[1]),
        .i_divisor (divisor_r[s]),
        .o_quotient(recip[s])
    );
  end

  // partial products of Xt r and Yt r
  always_ff @(posedge i_clk) begin
    if (advance) begin
      mul_slot_r <= carry_r[CARRY_LAST].slot;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        mul_r[s].u <= split_mul(carry_r[CARRY_LAST].smp[s].xt, recip[s]);
        mul_r[s].v <= split_mul(carry_r[CARRY_LAST].smp[s].yt, recip[s]);
        mul_r[s].shift <= carry_r[CARRY_LAST].smp[s].shift;
        mul_r[s].border <= carry_r[CARRY_LAST].smp[s].border;
      end
    end
  end

  // sum the partial products in two stages
  always_ff @(posedge i_clk) begin
    if (advance) begin
      pair_slot_r <= mul_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        pair_r[s].u <= join_pairs(mul_r[s].u);
        pair_r[s].v <= join_pairs(mul_r[s].v);
        pair_r[s].shift <= mul_r[s].shift;
        pair_r[s].border <= mul_r[s].border;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      prod_slot_r <= pair_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        prod_r[s].u <= join_parts(pair_r[s].u);
        prod_r[s].v <= join_parts(pair_r[s].v);
        prod_r[s].shift <= pair_r[s].shift;
        prod_r[s].border <= pair_r[s].border;
      end
    end
  end

  // scale to texel coordinates and saturate
  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_r.slot <= prod_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        out_r.uv[s].border <= prod_r[s].border;
        out_r.uv[s].u <= prod_r[s].border ? '0 : shift_sat(prod_r[s].u, prod_r[s].shift);
        out_r.uv[s].v <= prod_r[s].border ? '0 : shift_sat(prod_r[s].v, prod_r[s].shift);
      end
    end
  end

  slr_skid #(
      .WIDTH($bits(pdiv_out_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .o_ready(skid_ready),
      .i_data (out_r),
      .o_valid(o_out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out)
  );

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_skid_takes_last_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_valid_r && advance) |-> skid_ready);
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid}));
`endif

endmodule
