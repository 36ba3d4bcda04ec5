// Texel cache internal types

package slr_tcache_pkg;

  import slr_pkg::*;

  // banks, sets and ways
  localparam int BANK_W = $clog2(TC_BANKS);
  localparam int SET_W = 4;
  localparam int WAY_W = $clog2(TC_WAYS);
  localparam int LINE_W = SET_W + WAY_W;
  localparam int BANK_LINES = 1 << LINE_W;
  localparam int BANK_SETS = 1 << SET_W;
  localparam int ROW_W = AXI_DATA_W;

  // tile coordinates
  localparam int TX_W = 9;
  localparam int TY_W = 11;
  localparam int TXH_W = TX_W - 2;
  localparam int TYH_W = TY_W - 2;
  localparam int TEXCOORD_W = 13;
  localparam int NEXT_W = UV_W + 3 - UV_FRAC;
  localparam int HALF_W = 4;

  // MSHRs, shared by all banks and offered in groups
  localparam int MSHR_W = $clog2(TC_MSHRS);
  localparam int MSHR_GROUPS = 8;
  localparam int OFFER_W = $clog2(MSHR_GROUPS + 1);
  localparam int MSHR_RT_RESERVE = 16;
  localparam int LIMIT_HOLD = 64;
  localparam int LIMIT_HOLD_W = $clog2(LIMIT_HOLD + 1);

  // reorder queues, one per eye, then one per best-effort context
  localparam int NUM_QUEUES = NUM_EYES + NUM_CTX;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam logic [QUEUE_W-1:0] QUEUE_BE = QUEUE_W'(NUM_EYES);
  localparam int RT_QUEUE_DEPTH = TC_RT_POOL;
  localparam int BE_POOL = 512;
  localparam int BE_QUEUE_DEPTH = BE_POOL / NUM_CTX;

  // best-effort retry buffers
  localparam int RETRY_DEPTH = 64;
  localparam int RETRY_GAP = 8;
  localparam int GAP_W = $clog2(RETRY_GAP);
  localparam int PIN_W = 11;
  localparam int GROUP_CNT_W = 10;
  localparam int SLOT_CNT_W = 11;

  // Staging holds the largest group: four YUV layers in mesh mode.
  localparam int STAGE_DEPTH = 32;

  // best-effort group epochs, for the output's start rule
  localparam int EPOCHS = 4;
  localparam int EPOCH_W = $clog2(EPOCHS);
  localparam int MARK_CNT_W = $clog2(TC_BANKS + 1);

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_PENDING = 2'd1,
    LINE_VALID   = 2'd2
  } line_state_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [7:0]       surface;
    logic             plane;
    logic [TXH_W-1:0] txh;
    logic [TYH_W-1:0] tyh;
  } line_tag_t;

  localparam int LINE_TAG_W = $bits(line_tag_t);
  localparam int TAG_ROW_W = TC_WAYS * LINE_TAG_W;

  // one tap after clamping
  typedef struct packed {
    logic                  need;
    logic [TEXCOORD_W-1:0] i;
    logic [TEXCOORD_W-1:0] j;
  } tap_t;

  // per-slot layer facts carried down the lookup
  typedef struct packed {
    logic               luma;
    logic [CTX_W-1:0]   ctx;
    logic [7:0]         surface;
    logic               plane;
    logic [LSIZE_W-1:0] plane_height;
  } slot_ctx_t;

  // first tap of a sample moved one row pair on
  typedef struct packed {
    logic signed [NEXT_W-1:0] i;
    logic signed [NEXT_W-1:0] j;
  } next_tap_t;

  // line wanted from one bank in one pass
  typedef struct packed {
    logic             used;
    logic [SET_W-1:0] set;
    line_tag_t        tag;
    logic             reuse;
    logic             row1;
  } bank_req_t;

  // one pass of a slot: at most one line per bank
  typedef struct packed {
    slot_t                             slot;
    tap_info_t [NUM_SAMPLES-1:0]       info;
    logic                              luma;
    logic                              fill;
    logic                              last;
    logic [NUM_TEXELS-1:0]             served;
    logic [NUM_TEXELS-1:0][BANK_W-1:0] tap_bank;
    logic [NUM_TEXELS-1:0]             tap_row;
    logic [NUM_TEXELS-1:0][HALF_W-1:0] tap_half;
    logic [TC_BANKS-1:0]               bank_used;
    logic [TC_BANKS-1:0][LINE_W-1:0]   bank_line;
  } qentry_t;

  localparam int QENTRY_W = $bits(qentry_t);

  // pass with its lines, on the way to the tag stage
  typedef struct packed {
    qentry_t                  pass;
    bank_req_t [TC_BANKS-1:0] req;
  } lookup_t;

  // MSHR allocation from the lookup
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [LINE_W-1:0] line;
    logic [TX_W-1:0]   tx;
    logic [TY_W-1:0]   ty;
    logic              eye;
    logic [SET_BANK_W-1:0] bind_bank;
    logic [1:0]        layer;
    logic              plane;
    logic [CTX_W-1:0]  ctx;
    logic              rt;
    logic              row1;
  } mshr_alloc_t;

  // texel row write from a fill
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [LINE_W-1:0] line;
    logic              row;
    logic [ROW_W-1:0]  data;
  } fill_wr_t;

  // Set index within a bank. The two halves of tyh[3:0] swap places so that
  // a tilted row of tiles spreads over the sets instead of repeating a few.
  function automatic logic [SET_W-1:0] set_hash(input logic [TXH_W-1:0] txh,
                                                input logic [TYH_W-1:0] tyh,
                                                input logic [7:0] surface, input logic plane);
    return txh[3:0] ^ {tyh[1:0], tyh[3:2]} ^ {1'b0, txh[6:4]} ^ tyh[7:4] ^ {3'b000, tyh[8]}
        ^ surface[3:0] ^ surface[7:4] ^ {3'b000, plane};
  endfunction

  // tile and bank of a texel, 8 x 2 texels or 16 x 2 luma samples a line
  function automatic logic [TX_W-1:0] tile_x(input logic [TEXCOORD_W-1:0] i, input logic luma);
    return luma ? TX_W'(i >> 4) : TX_W'(i >> 3);
  endfunction

  function automatic logic [TY_W-1:0] tile_y(input logic [TEXCOORD_W-1:0] j);
    return TY_W'(j >> 1);
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [1:0] tx_low, input logic [1:0] ty_low);
    return {tx_low, ty_low};
  endfunction

endpackage
