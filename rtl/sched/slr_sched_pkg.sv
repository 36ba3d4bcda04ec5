// Slice scheduler internal types

package slr_sched_pkg;

  import slr_pkg::*;

  localparam int SLOTS_PER_QUAD = 2 * NUM_LAYERS;
  localparam int SLOT_CNT_W = $clog2(SLOTS_PER_QUAD + 1);
  localparam int FLIGHT_W = 12;
  localparam int BE_CREDITS = 64;
  localparam int CREDIT_W = $clog2(BE_CREDITS + 1);
  localparam int TURN_WAIT_CYCLES = 1024;
  localparam int TURN_WAIT_W = $clog2(TURN_WAIT_CYCLES + 1);
  localparam int DEFICIT_W = 26;
  localparam int QW_W = 24;
  localparam int TILE_W = COORD_W - 4;
  localparam int QUAD_FIFO_DEPTH = 4;

  // one quad from stage 0, before coverage
  typedef struct packed {
    logic               be;
    logic               eye;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    logic [1:0]         scale;
    logic [CTX_W-1:0]   ctx;
    logic [TAG_W-1:0]   tag;
    logic [SET_BANK_W-1:0] pose_bank;
    logic [SET_BANK_W-1:0] bind_bank;
    logic               sof;
    logic               eol;
    logic               eof;
    logic [COORD_W-1:0] col0;
    logic [COORD_W-1:0] col1;
    logic [COORD_W-1:0] row0;
    logic [COORD_W-1:0] row1;
    logic [NUM_PIX-1:0] pix_mask;
  } quad_t;

  // quad with its layer list, as queued for issue
  typedef struct packed {
    quad_t                              quad;
    logic [NUM_LAYERS-1:0][NUM_PIX-1:0] mask;
    logic [NUM_LAYERS-1:0][CTX_W-1:0]   owner;
    logic [NUM_LAYERS-1:0]              fill;
    logic [SLOTS_PER_QUAD-1:0]          slots;
  } cover_t;

  // best-effort job position, in tiles and quads
  typedef struct packed {
    logic [TILE_W-1:0] tile_x;
    logic [TILE_W-1:0] tile_y;
    logic [2:0]        quad_x;
    logic [2:0]        quad_y;
  } be_pos_t;

  typedef enum logic [1:0] {
    PF_NEED  = 2'd0,
    PF_SENT  = 2'd1,
    PF_READY = 2'd2
  } pf_state_e;

endpackage
