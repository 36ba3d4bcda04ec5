// Display output and writeback internal types

package slr_out_pkg;

  import slr_pkg::*;

  // line FIFO: even and odd lines in separate RAMs
  localparam int LINE_BEATS = MAX_PANEL / AXIS_PIX;
  localparam int BEAT_W = $clog2(LINE_BEATS + 1);
  localparam int LINES_PER_RAM = LINE_FIFO_LINES / 2;
  localparam int LF_DEPTH = LINES_PER_RAM * LINE_BEATS;
  localparam int LF_ADDR_W = $clog2(LF_DEPTH);
  localparam int SLOT_W = $clog2(LINE_FIFO_LINES);
  localparam int GLINE_W = 16;
  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);

  typedef struct packed {
    logic [AXIS_PIX-1:0]            protect;
    logic [AXIS_PIX-1:0][PIX_W-1:0] pix;
  } lf_word_t;

  typedef struct packed {
    logic [GLINE_W-1:0] line;
    logic [BEAT_W-1:0]  beat;
  } lf_pos_t;

  // writeback tile assembly
  localparam int TILE_QUADS = TILE_PIX / 2;
  localparam int WB_BEATS = 4;
  localparam int WB_PAIR_DEPTH = 3;
  localparam int WB_PAIR_CNT_W = $clog2(WB_PAIR_DEPTH + 1);
  localparam int WB_MAX_OUT = 64;
  localparam int WB_OUT_W = $clog2(WB_MAX_OUT + 1);
  localparam int WB_PTR_W = $clog2(WB_MAX_OUT);
  localparam int WB_PITCH_W = 24;
  localparam int WB_PROD_W = COORD_W + WB_PITCH_W;

  // per-context staging queues, two quads per read
  localparam int WB_STAGE_IDX_W = $clog2(WB_STAGE_QUADS);
  localparam int WB_STAGE_CNT_W = WB_STAGE_IDX_W + 1;
  localparam int WB_STAGE_ROWS = WB_STAGE_QUADS / 2;
  localparam int WB_PEND_W = $clog2(WB_STAGE_QUADS + WB_PAIR_DEPTH + 1);

  typedef logic [NUM_PIX-1:0][TEXEL_W-1:0] wb_quad_t;

  // one staged quad
  typedef struct packed {
    logic               row_end;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    wb_quad_t           words;
  } wb_entry_t;

  // one row pair of a tile, as two bursts of two beats
  typedef struct packed {
    logic [CTX_W-1:0]                    ctx;
    logic [ADDR_W-1:0]                   addr0;
    logic [ADDR_W-1:0]                   addr1;
    logic                                two_rows;
    logic                                tile_end;
    logic [TILE_PIX-1:0]                 pix_mask;
    logic [WB_BEATS-1:0][AXI_DATA_W-1:0] data;
  } wb_pair_t;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] dst_w;
    logic               two_rows;
    logic               tile_end;
  } wb_meta_t;

endpackage
