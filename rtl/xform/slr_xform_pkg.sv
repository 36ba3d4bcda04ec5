// Homography types

package slr_xform_pkg;

  import slr_pkg::*;

  // X and Y are only needed modulo 2^58 and W modulo 2^59. The product sums
  // are kept two bits wider, so that they stay exact modulo 2^59 after the
  // shift by two, and synthesis trims the unused top bits.
  localparam int SUM_W = WF_W + 2;
  localparam int SUM_SHIFT = 2;
  localparam int XT_SHIFT = 16;

  // products per sample: h0 px, h1 py, h3 px, h4 py, h6 px, h7 py
  localparam int NUM_PROD = 6;

  // Baugh-Wooley rows of one h x p product, the last one constant
  localparam int PROD_ROWS = POS_W + 1;

  // rows of the two products in carry-save form, then of the shifted sum and the offset
  localparam int PAIR_ROWS = 4;
  localparam int TERM_ROWS = 3;

  typedef logic [SUM_W-1:0] sum_t;

  // one value in carry-save form
  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } csa_t;

  typedef csa_t [NUM_PROD-1:0] sample_prod_t;

  // X, Y and W of one sample in carry-save form
  typedef struct packed {
    csa_t x;
    csa_t y;
    csa_t w;
  } sample_term_t;

  // constant terms h2, h5, h8 of one layer
  typedef logic signed [2:0][HCOEF_W-1:0] hconst_t;

  // rows left after one level of three-to-two adders
  function automatic int tree_rows(input int rows, input int level);
    int count;
    count = rows;
    for (int l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  // The negated sign rows of the Baugh-Wooley array are added inverted, and
  // this constant subtracts the ones that the inversion adds.
  function automatic sum_t bw_const(input int a_w, input int b_w);
    sum_t k;
    k = '0;
    for (int j = 0; j < b_w - 1; j++) begin
      k = k - (sum_t'(1) << (a_w - 1 + j));
    end
    for (int i = 0; i < a_w - 1; i++) begin
      k = k - (sum_t'(1) << (i + b_w - 1));
    end
    return k;
  endfunction

endpackage
