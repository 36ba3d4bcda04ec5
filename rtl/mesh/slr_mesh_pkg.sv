// Mesh unit types

package slr_mesh_pkg;

  import slr_pkg::*;

  // vertex layout
  localparam int VERTEX_COORDS = 2 * NUM_CHAN;
  localparam int VERTEX_VALUE_W = 32;
  localparam int VERTEX_W = VERTEX_COORDS * VERTEX_VALUE_W;
  localparam int VERTEX_BYTES_LOG2 = 5;
  localparam int CELL_LOG2 = 4;
  localparam int TX_W = COORD_W + 4;
  localparam int VINDEX_W = TX_W - CELL_LOG2 - 1;

  // Vertex buffer: four RAMs chosen by the parities of column and row. Each
  // eye and layer has two row banks per row parity, so a row kept for the
  // next slice and the row read beside it never overwrite a row in use.
  localparam int NUM_VB_RAMS = 4;
  localparam int ROW_VERTICES = MAX_PANEL / TILE_PIX + 1;
  localparam int HALF_ROW = (ROW_VERTICES + 1) / 2;
  localparam int ROW_BANKS = 2;
  localparam int NUM_RT_REGIONS = NUM_EYES * ROW_BANKS * NUM_LAYERS;
  localparam int BE_SIDE = 5;
  localparam int BE_LAYER_WORDS = BE_SIDE * BE_SIDE;
  localparam int BE_BASE = NUM_RT_REGIONS * HALF_ROW;
  localparam int BE_TILE_WORDS = NUM_LAYERS * BE_LAYER_WORDS;
  localparam int VB_DEPTH = BE_BASE + NUM_VTX_TILES * BE_TILE_WORDS;
  localparam int VB_ADDR_W = $clog2(VB_DEPTH);

  // reads in flight, an equal share for each context
  localparam int NUM_READS = 16;
  localparam int READ_IDX_W = $clog2(NUM_READS);
  localparam int READ_CNT_W = $clog2(NUM_READS + 1);
  localparam int MAX_BURST = 16;
  localparam int BEAT_W = $clog2(MAX_BURST);
  localparam int PAGE_BEATS = 4096 >> VERTEX_BYTES_LOG2;
  localparam int CTX_READS = NUM_READS / NUM_CTX;
  localparam int CTX_READ_CNT_W = $clog2(CTX_READS + 1);

  // fetch jobs: one per eye for display slices, one for writeback tiles
  localparam int NUM_JOBS = NUM_EYES + 1;
  localparam int JOB_W = 2;
  localparam logic [JOB_W-1:0] JOB_BE = JOB_W'(NUM_EYES);

  // one fetch walker per layer of each job, numbered {job, layer}
  localparam int LAYER_W = 2;
  localparam int NUM_WALKERS = NUM_JOBS * NUM_LAYERS;
  localparam int WALKER_W = JOB_W + LAYER_W;

  localparam int AHEAD_W = 4;

  typedef logic signed [VERTEX_COORDS-1:0][VERTEX_VALUE_W-1:0] vertex_t;

  typedef enum logic [2:0] {
    FETCH_IDLE  = 3'd0,
    FETCH_LAYER = 3'd1,
    FETCH_ROW   = 3'd2,
    FETCH_ADDR  = 3'd3,
    FETCH_BURST = 3'd4
  } fetch_state_e;

  // where the beats of one read go; a writeback read keeps its tile entry in vbank
  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic                 vbank;
    logic [1:0]           layer;
    logic [CTX_W-1:0]     ctx;
    logic                 row_parity;
    logic [VB_ADDR_W-1:0] base;
    logic [VINDEX_W-2:0]  first_half;
    logic [VINDEX_W-1:0]  column;
  } read_entry_t;

  // first word of a display region: eye, row bank and layer
  function automatic logic [VB_ADDR_W-1:0] rt_region(input logic eye, input logic row_bank,
                                                     input logic [1:0] layer);
    return VB_ADDR_W'({eye, row_bank, layer}) * VB_ADDR_W'(HALF_ROW);
  endfunction

  // first word of a writeback row of one layer in a tile entry
  function automatic logic [VB_ADDR_W-1:0] be_row(
      input logic [VTX_ENTRY_W-1:0] entry, input logic [1:0] layer, input logic [2:0] half_row);
    return VB_ADDR_W'(BE_BASE) + VB_ADDR_W'(entry) * VB_ADDR_W'(BE_TILE_WORDS)
           + VB_ADDR_W'(layer) * VB_ADDR_W'(BE_LAYER_WORDS)
           + VB_ADDR_W'(half_row) * VB_ADDR_W'(BE_SIDE);
  endfunction

endpackage
