// Sharpen internal types

package slr_sharp_pkg;

  import slr_pkg::*;

  localparam int WIN_ROWS = 4;
  localparam int WIN_COLS = 4;
  localparam int KERN = 3;
  localparam int ACC_W = COMP_CH_W + 13;
  localparam int OUT_DEPTH = 16;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int LB_DEPTH = MAX_PANEL / 2;
  localparam int LB_ADDR_W = $clog2(LB_DEPTH);
  localparam int LB_WORD_W = NUM_PIX * (COMP_PIX_W + 1);

  // one pixel column of the four rows y-2 to y+1
  typedef struct packed {
    logic [WIN_ROWS-1:0][COMP_PIX_W-1:0] pix;
    logic [WIN_ROWS-1:0]                 protect;
  } column_t;

  typedef column_t [1:0] block_t;

  // position and edge flags of one column block
  typedef struct packed {
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    logic [1:0]         row_valid;
    logic               first_col;
    logic               last_col;
    logic               first_row;
    logic               flush;
    logic               eof;
    logic [SKIP_W-1:0]  skip;
  } token_t;

  // line buffer word: rows y and y+1 at x and x+1
  typedef struct packed {
    logic [NUM_PIX-1:0][COMP_PIX_W-1:0] pix;
    logic [NUM_PIX-1:0]                 protect;
  } lb_word_t;

  // beat position carried beside the window
  typedef struct packed {
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    logic [1:0]         row_valid;
    logic [NUM_PIX-1:0] protect;
    logic               eof;
    logic [SKIP_W-1:0]  skip;
  } beat_meta_t;

  typedef logic signed [7:0] coef_t;
  typedef coef_t [KERN-1:0][KERN-1:0] kernel_t;

endpackage
