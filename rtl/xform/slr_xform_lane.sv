// Homography of one sample

module slr_xform_lane
  import slr_pkg::*;
  import slr_xform_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_advance_nxt,
    input  pos_t                                    i_pos,
    input  logic signed [NUM_PROD-1:0][HCOEF_W-1:0] i_coef,
    input  hconst_t                                 i_const,
    output triple_t                                 o_trip,
    output logic                                    o_advance
);

  localparam sum_t LOW_MASK = (sum_t'(1) << SUM_SHIFT) - 1;

  logic               advance_r;
  pos_t               in_pos_r;
  pos_t               sel_pos_r;
  sample_prod_t       prod;
  sample_prod_t       prod_r;
  sum_t         [2:0] offset;
  csa_t         [2:0] pair;
  csa_t         [2:0] term_sum;
  sample_term_t       term;
  sample_term_t       term_r;
  triple_t            trip_r;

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

  // capture the position, then wait out the homography select
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      in_pos_r  <= i_pos;
      sel_pos_r <= in_pos_r;
    end
  end

  // products in carry-save form
  for (genvar k = 0; k < NUM_PROD; k++) begin : g_prod
    slr_xform_mul u_mul (
        .i_h   (i_coef[k]),
        .i_p   ((k % 2 == 0) ? sel_pos_r.x : sel_pos_r.y),
        .o_prod(prod[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      prod_r <= prod;
    end
  end

  // add the two products of X, Y and W
  for (genvar k = 0; k < 3; k++) begin : g_pair
    slr_xform_csa #(
        .ROWS(PAIR_ROWS)
    ) u_pair (
        .i_rows({prod_r[2*k+1].carry, prod_r[2*k+1].sum, prod_r[2*k].carry, prod_r[2*k].sum}),
        .o_sum (pair[k])
    );
  end

  // Shift both rows down by two before the offset. No carry is lost,
  // because every carry row enters the pair tree with bit 0 clear, so the
  // pair's carry row has its low two bits clear (checked below).
  assign offset[0] = sum_t'($signed(i_const[0])) << 18;
  assign offset[1] = sum_t'($signed(i_const[1])) << 18;
  assign offset[2] = sum_t'($signed(i_const[2])) << 26;

  for (genvar k = 0; k < 3; k++) begin : g_term
    slr_xform_csa #(
        .ROWS(TERM_ROWS)
    ) u_term (
        .i_rows({offset[k], pair[k].carry >> SUM_SHIFT, pair[k].sum >> SUM_SHIFT}),
        .o_sum (term_sum[k])
    );
  end

  assign term.x = term_sum[0];
  assign term.y = term_sum[1];
  assign term.w = term_sum[2];

  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      term_r <= term;
    end
  end

  // resolve the carries into X, Y and W
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      // The low 16 bits of X and Y are dropped by the format of Xt and Yt,
      // and the top bits of every sum are outside the range of the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      sum_t x_sum;
      sum_t y_sum;
      sum_t w_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      x_sum = term_r.x.sum + term_r.x.carry;
      y_sum = term_r.y.sum + term_r.y.carry;
      w_sum = term_r.w.sum + term_r.w.carry;
      trip_r.x <= x_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
      trip_r.y <= y_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
      trip_r.w <= w_sum[WF_W-1:0];
    end
  end

  assign o_trip = trip_r;

`ifndef SYNTHESIS
  for (genvar k = 0; k < 3; k++) begin : g_check
    a_pair_low_carry_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pair[k].carry & LOW_MASK) == '0);
  end
`endif

endmodule
