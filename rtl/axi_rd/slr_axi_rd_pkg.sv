// AXI read master types

package slr_axi_rd_pkg;

  import slr_pkg::*;

  localparam int NUM_CLIENTS = 3;
  localparam int CLIENT_W = 2;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int FIRST_LEND_ID = NUM_CTX;
  localparam int FRONT_DEPTH = 3;
  localparam int FRONT_CNT_W = $clog2(FRONT_DEPTH + 1);
  localparam int NUM_LEND_IDS = NUM_IDS - FIRST_LEND_ID;
  localparam int LEND_W = $clog2(NUM_LEND_IDS + 1);
  localparam int OPEN_W = $clog2(NUM_CTX + 1);
  localparam int ID_DEPTH = 64;
  localparam int OUT_CNT_W = 9;
  localparam int OUT_CAP_NONE = 255;
  localparam int TOKEN_W = 16;
  localparam int BEAT_BYTES_LOG2 = 5;
  localparam int READ_BYTES_W = 4 + BEAT_BYTES_LOG2 + 1;
  localparam int US_CNT_W = 12;

  // bytes and reads a two-beat line fill needs
  localparam int FILL_BYTES = LINE_BYTES;
  localparam int FILL_READS = 2;

  // Each context's queue region in RAM holds every read the cache's MSHRs
  // can have waiting, so the cache is never refused for a full queue.
  localparam int CTX_RAM_DEPTH = FILL_READS * TC_MSHRS;

  // one queued read of a context
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [3:0]          len;
    logic [CLIENT_W-1:0] client;
    logic [7:0]          tag;
  } ctx_req_t;

  // routing fields of one outstanding read
  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [7:0]          tag;
  } track_t;

  // one R beat as registered
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  // next set bit of a request vector after the last grant, wrapping
  function automatic int unsigned rr_pick(input logic [NUM_CTX-1:0] request,
                                          input logic [CTX_W-1:0] last);
    int unsigned pick;
    pick = 0;
    for (int step = NUM_CTX; step >= 1; step--) begin
      if (request[(int'(last)+step)%NUM_CTX]) begin
        pick = unsigned'((int'(last) + step) % NUM_CTX);
      end
    end
    return pick;
  endfunction

endpackage
