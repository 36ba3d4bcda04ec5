// Homography types

package slr_xform_pkg;

  import slr_pkg::*;

  localparam int H_LO_W = 16;
  localparam int P_LO_W = 12;
  localparam int PP_W = 29;
  localparam int SUM_W = WF_W;
  localparam int XT_SHIFT = 16;

  // products per sample: h0 px, h1 py, h3 px, h4 py, h6 px, h7 py
  localparam int NUM_PROD = 6;

  // four partial products of one 32 x 24 product
  typedef struct packed {
    logic signed [PP_W-1:0] hi_hi;
    logic signed [PP_W-1:0] hi_lo;
    logic signed [PP_W-1:0] lo_hi;
    logic signed [PP_W-1:0] lo_lo;
  } pprod_t;

  typedef pprod_t [NUM_PROD-1:0] sample_pp_t;

  // two summands each of X, Y and W of one sample
  typedef struct packed {
    logic signed [1:0][SUM_W-1:0] x;
    logic signed [1:0][SUM_W-1:0] y;
    logic signed [1:0][SUM_W-1:0] w;
  } sample_term_t;

  // constant terms h2, h5, h8 of one layer
  typedef logic signed [2:0][HCOEF_W-1:0] hconst_t;

  // split h x p into partial products
  function automatic pprod_t split_mul(input logic [HCOEF_W-1:0] h, input logic [POS_W-1:0] p);
    logic signed [HCOEF_W-H_LO_W-1:0] h_hi;
    logic signed [          H_LO_W:0] h_lo;
    logic signed [  POS_W-P_LO_W-1:0] p_hi;
    logic signed [          P_LO_W:0] p_lo;
    pprod_t                           pp;
    h_hi = h[HCOEF_W-1:H_LO_W];
    h_lo = {1'b0, h[H_LO_W-1:0]};
    p_hi = p[POS_W-1:P_LO_W];
    p_lo = {1'b0, p[P_LO_W-1:0]};
    pp.hi_hi = h_hi * p_hi;
    pp.hi_lo = h_hi * p_lo;
    pp.lo_hi = h_lo * p_hi;
    pp.lo_lo = h_lo * p_lo;
    return pp;
  endfunction

  // weight the partial products and add them
  function automatic logic signed [SUM_W-1:0] join_mul(input pprod_t pp);
    logic signed [SUM_W-1:0] hi_hi;
    logic signed [SUM_W-1:0] hi_lo;
    logic signed [SUM_W-1:0] lo_hi;
    logic signed [SUM_W-1:0] lo_lo;
    hi_hi = SUM_W'(pp.hi_hi);
    hi_lo = SUM_W'(pp.hi_lo);
    lo_hi = SUM_W'(pp.lo_hi);
    lo_lo = SUM_W'(pp.lo_lo);
    return (hi_hi <<< (H_LO_W + P_LO_W)) + (hi_lo <<< H_LO_W) + (lo_hi <<< P_LO_W) + lo_lo;
  endfunction

endpackage
