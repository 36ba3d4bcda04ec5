// Top-level testbench types and helpers

package slr_tb_pkg;

  typedef enum int {
    LEFT  = 0,
    RIGHT = 1
  } eye_e;

  typedef enum int {
    RGBA8   = 0,
    RGB10A2 = 1,
    YUV420  = 2
  } tex_fmt_e;

  typedef enum int {
    FULL    = 0,
    HALF    = 1,
    QUARTER = 2,
    EIGHTH  = 3
  } scale_e;

  typedef enum int {
    HOMOGRAPHY = 0,
    MESH       = 1,
    WARP_AUTO  = 2
  } warp_e;

  localparam int WRITEBACK = 1;

  // AXI protection values of a context
  localparam bit [2:0] SECURE = 3'b000;
  localparam bit [2:0] NONSECURE = 3'b010;

  // APB protection of driver accesses
  localparam bit [2:0] APB_PRIV_SECURE = 3'b001;
  localparam bit [2:0] APB_PRIV_NONSECURE = 3'b011;
  localparam bit [2:0] APB_USER_NONSECURE = 3'b010;

  localparam real CLOCK_HZ = 450.0e6;

  typedef int hmat_t[9];

  // pixel word helpers
  function automatic int unsigned pix_word(int r, int g, int b);
    return (int'(b[9:0]) << 20) | (int'(g[9:0]) << 10) | int'(r[9:0]);
  endfunction

  function automatic int chan(int unsigned word, int c);
    return int'((word >> (10 * c)) & 32'h3FF);
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int round_fixed(real value, int frac_bits);
    real scaled = value * (2.0 ** frac_bits);
    return scaled < 0.0 ? -int'(-scaled + 0.5) : int'(scaled + 0.5);
  endfunction

  // Build a homography mapping panel pixels to texels: rotate by angle about the
  // panel point (pcx, pcy), scale by texels per pixel and land on (tcx, tcy).
  // The bottom row is g px + h py + k with k chosen so W is 1 at the panel point.
  function automatic void make_homography(output hmat_t h, input real angle_deg,
                                          input real scale, input real pcx, input real pcy,
                                          input real tcx, input real tcy,
                                          input real gx = 0.0, input real gy = 0.0);
    real theta = angle_deg * 3.14159265358979 / 180.0;
    real c = $cos(theta) * scale;
    real s = $sin(theta) * scale;
    real k = 1.0 - gx * pcx - gy * pcy;
    h[0] = round_fixed(c, 24);
    h[1] = round_fixed(-s, 24);
    h[2] = round_fixed(tcx - (c * pcx - s * pcy), 16);
    h[3] = round_fixed(s, 24);
    h[4] = round_fixed(c, 24);
    h[5] = round_fixed(tcy - (s * pcx + c * pcy), 16);
    h[6] = round_fixed(gx, 40);
    h[7] = round_fixed(gy, 40);
    h[8] = round_fixed(k, 24);
  endfunction

endpackage
