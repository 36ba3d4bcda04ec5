// Perspective divide types

package slr_pdiv_pkg;

  import slr_pkg::*;

  localparam int DIV_STAGES = RECIP_W;
  localparam int REM_W = RECIP_W + 2;
  localparam int SHIFT_W = 6;
  localparam int LEAD_MIN = 16;
  localparam int LEAD_MAX = 57;
  localparam int PROD_W = XT_W + RECIP_W;
  localparam int X_PART_W = 14;
  localparam int R_PART_W = 12;
  localparam int PP_W = X_PART_W + R_PART_W + 1;
  localparam int PAIR_W = X_PART_W + RECIP_W + 2;

  // u and v take 4 Xt r
  localparam int UV_GAIN_SHIFT = 2;
  localparam int SCALED_W = PROD_W + UV_GAIN_SHIFT;

  localparam logic signed [SCALED_W-1:0] UV_MAX = SCALED_W'((1 << (UV_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] UV_MIN = -SCALED_W'(1 << (UV_W - 1));

  // top dividend bits 46:24 of 2^47 - 1, the first partial remainder
  localparam logic [REM_W-1:0] REM_INIT = REM_W'((1 << (RECIP_W - 1)) - 1);

  // what one sample carries past the divider
  typedef struct packed {
    logic signed [XT_W-1:0] xt;
    logic signed [XT_W-1:0] yt;
    logic [SHIFT_W-1:0]     shift;
    logic                   border;
  } carry_t;

  typedef struct packed {
    slot_t                    slot;
    carry_t [NUM_SAMPLES-1:0] smp;
  } carry_slot_t;

  // six partial products of Xt x r
  typedef logic signed [5:0][PP_W-1:0] pprod_t;

  typedef struct packed {
    pprod_t             u;
    pprod_t             v;
    logic [SHIFT_W-1:0] shift;
    logic               border;
  } mul_smp_t;

  // Xt parts times the whole of r
  typedef logic signed [2:0][PAIR_W-1:0] pair_t;

  typedef struct packed {
    pair_t              u;
    pair_t              v;
    logic [SHIFT_W-1:0] shift;
    logic               border;
  } pair_smp_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] u;
    logic signed [PROD_W-1:0] v;
    logic [SHIFT_W-1:0]       shift;
    logic                     border;
  } prod_smp_t;

  // split Xt x r over three parts of Xt and two of r
  function automatic pprod_t split_mul(input logic [XT_W-1:0] x, input logic [RECIP_W-1:0] r);
    logic signed [X_PART_W-1:0] x_hi;
    logic signed [  X_PART_W:0] x_mid;
    logic signed [  X_PART_W:0] x_lo;
    logic signed [  R_PART_W:0] r_hi;
    logic signed [  R_PART_W:0] r_lo;
    pprod_t                     pp;
    x_hi  = x[XT_W-1:2*X_PART_W];
    x_mid = {1'b0, x[2*X_PART_W-1:X_PART_W]};
    x_lo  = {1'b0, x[X_PART_W-1:0]};
    r_hi  = {1'b0, r[RECIP_W-1:R_PART_W]};
    r_lo  = {1'b0, r[R_PART_W-1:0]};
    pp[0] = x_lo * r_lo;
    pp[1] = x_lo * r_hi;
    pp[2] = x_mid * r_lo;
    pp[3] = x_mid * r_hi;
    pp[4] = x_hi * r_lo;
    pp[5] = x_hi * r_hi;
    return pp;
  endfunction

  // join the products of each Xt part
  function automatic pair_t join_pairs(input pprod_t pp);
    pair_t pair;
    for (int j = 0; j < 3; j++) begin
      pair[j] = PAIR_W'($signed(pp[2*j])) + (PAIR_W'($signed(pp[2*j+1])) <<< R_PART_W);
    end
    return pair;
  endfunction

  // Add half of the last kept bit so that u and v round to nearest. The term
  // is taken before the gain of four, so shifts of two or less need none.
  function automatic logic signed [PROD_W-1:0] join_parts(input pair_t pair,
                                                          input logic [SHIFT_W-1:0] shift);
    logic signed [PROD_W-1:0] joined;
    logic signed [PROD_W-1:0] half;
    joined = PROD_W'($signed(pair[0])) + (PROD_W'($signed(pair[1])) <<< X_PART_W) +
        (PROD_W'($signed(pair[2])) <<< (2 * X_PART_W));
    half = '0;
    if (shift > SHIFT_W'(UV_GAIN_SHIFT)) begin
      half = PROD_W'(1) << (shift - SHIFT_W'(UV_GAIN_SHIFT + 1));
    end
    return joined + half;
  endfunction

  // scale by four, shift and clamp to the signed UV_W range
  function automatic logic signed [UV_W-1:0] shift_sat(input logic signed [PROD_W-1:0] p,
                                                       input logic [SHIFT_W-1:0] shift);
    logic signed [SCALED_W-1:0] q;
    q = (SCALED_W'(p) <<< UV_GAIN_SHIFT) >>> shift;
    if (q > UV_MAX) return UV_MAX[UV_W-1:0];
    if (q < UV_MIN) return UV_MIN[UV_W-1:0];
    return q[UV_W-1:0];
  endfunction

endpackage
