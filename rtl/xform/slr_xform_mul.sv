// Signed h x p product in carry-save form

module slr_xform_mul
  import slr_pkg::*;
  import slr_xform_pkg::*;
(
    input  logic [HCOEF_W-1:0] i_h,
    input  logic [  POS_W-1:0] i_p,
    output csa_t               o_prod
);

  localparam int A_W = HCOEF_W;
  localparam int B_W = POS_W;
  localparam sum_t BW_CONST = bw_const(A_W, B_W);

  sum_t [PROD_ROWS-1:0] rows;

  // Build one row per bit of p. The sign bit of h in rows below the last,
  // and every other bit of h in the last row, carry negative weight and are
  // inverted.
  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      logic [A_W-1:0] bits;
      bits = i_h & {A_W{i_p[j]}};
      if (j < B_W - 1) begin
        bits[A_W-1] = !bits[A_W-1];
      end else begin
        bits[A_W-2:0] = ~bits[A_W-2:0];
      end
      rows[j] = sum_t'(bits) << j;
    end
    rows[B_W] = BW_CONST;
  end

  slr_xform_csa #(
      .ROWS(PROD_ROWS)
  ) u_tree (
      .i_rows(rows),
      .o_sum (o_prod)
  );

endmodule
