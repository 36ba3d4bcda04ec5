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

  logic         advance_r;
  pos_t         in_pos_r;
  pos_t         sel_pos_r;
  sample_pp_t   pp_r;
  sample_term_t term_r;
  triple_t      trip_r;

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

  // partial products
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      for (int k = 0; k < NUM_PROD; k++) begin
        pp_r[k] <= split_mul(i_coef[k], (k % 2 == 0) ? sel_pos_r.x : sel_pos_r.y);
      end
    end
  end

  // join each product, the offset rides with the second one
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      term_r.x[0] <= join_mul(pp_r[0]);
      term_r.x[1] <= join_mul(pp_r[1]) + (SUM_W'($signed(i_const[0])) <<< 18);
      term_r.y[0] <= join_mul(pp_r[2]);
      term_r.y[1] <= join_mul(pp_r[3]) + (SUM_W'($signed(i_const[1])) <<< 18);
      term_r.w[0] <= join_mul(pp_r[4]);
      term_r.w[1] <= join_mul(pp_r[5]) + (SUM_W'($signed(i_const[2])) <<< 26);
    end
  end

  // add the two terms into X, Y and W
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      // The low 16 bits of X and Y are dropped by the format of Xt and Yt.
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [SUM_W-1:0] x_sum;
      logic signed [SUM_W-1:0] y_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [SUM_W-1:0] w_sum;
      x_sum = term_r.x[0] + term_r.x[1];
      y_sum = term_r.y[0] + term_r.y[1];
      w_sum = term_r.w[0] + term_r.w[1];
      trip_r.x <= x_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
      trip_r.y <= y_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
      trip_r.w <= w_sum[WF_W-1:0];
    end
  end

  assign o_trip = trip_r;

endmodule
