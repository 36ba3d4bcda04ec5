// Slice scheduler internal types

package slr_sched_pkg;

  import slr_pkg::*;

  // slots of one layer over a group: quad q and plane p at bit 2q + p
  localparam int SLOTS_PER_LAYER = 2 * GROUP_QUADS;
  localparam int SLOTS_PER_GROUP = NUM_LAYERS * SLOTS_PER_LAYER;
  localparam int SLOT_CNT_W = $clog2(SLOTS_PER_GROUP + 1);
  localparam int LIVE_CNT_W = $clog2(GROUP_QUADS + 1);
  localparam int FLIGHT_W = 12;
  localparam int BE_CREDITS = 64;
  localparam int CREDIT_W = $clog2(BE_CREDITS + 1);
  localparam int TURN_WAIT_CYCLES = 1024;
  localparam int TURN_WAIT_W = $clog2(TURN_WAIT_CYCLES + 1);
  localparam int DEFICIT_W = 26;
  localparam int QW_W = 24;
  localparam int TILE_W = COORD_W - 4;
  localparam int GROUP_FIFO_DEPTH = 4;
  localparam int LEAD_W = 16;
  localparam int BACKLOG_W = 14;

  // one group from the walker, before coverage
  typedef struct packed {
    logic                   be;
    logic                   eye;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [1:0]             scale;
    logic [CTX_W-1:0]       ctx;
    logic [TAG_W-1:0]       tag;
    logic [SET_BANK_W-1:0]  pose_bank;
    logic [SET_BANK_W-1:0]  bind_bank;
    logic                   sof;
    logic                   eol;
    logic                   eof;
    logic [SKIP_W-1:0]      skip;
    logic [GROUP_QUADS-1:0] live_quads;
    logic [GROUP_PIX-1:0]   pix_mask;
  } group_t;

  // panel sample columns and rows of a group's pixels
  typedef struct packed {
    logic [GROUP_WIDTH-1:0][COORD_W-1:0] col;
    logic [1:0][COORD_W-1:0]             row;
  } sample_t;

  // group with its layer list, as queued for issue
  typedef struct packed {
    group_t                                     group;
    logic [NUM_LAYERS-1:0][GROUP_PIX-1:0]       mask;
    logic [NUM_LAYERS-1:0][CTX_W-1:0]           owner;
    logic [NUM_LAYERS-1:0]                      fill;
    logic [NUM_LAYERS-1:0]                      mesh;
    logic [NUM_LAYERS-1:0][SLOTS_PER_LAYER-1:0] slots;
  } cover_t;

  // best-effort job position: tile, group column and row pair in the tile
  typedef struct packed {
    logic [TILE_W-1:0] tile_x;
    logic [TILE_W-1:0] tile_y;
    logic [1:0]        group_x;
    logic [2:0]        row;
  } be_pos_t;

  typedef enum logic [1:0] {
    PF_NEED  = 2'd0,
    PF_SENT  = 2'd1,
    PF_READY = 2'd2
  } pf_state_e;

  function automatic logic [LIVE_CNT_W-1:0] live_count(input logic [GROUP_QUADS-1:0] live);
    logic [LIVE_CNT_W-1:0] count;
    count = '0;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      count = count + LIVE_CNT_W'(live[q]);
    end
    return count;
  endfunction

endpackage
