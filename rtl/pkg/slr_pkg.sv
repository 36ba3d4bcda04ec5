// Sylvite-LSR shared types

package slr_pkg;

  // engine sizes
  localparam int NUM_CTX = 8;
  localparam int NUM_EYES = 2;
  localparam int NUM_LAYERS = 4;
  localparam int NUM_SLOTS_BIND = NUM_EYES * NUM_LAYERS;
  localparam int NUM_PIX = 4;
  localparam int NUM_CHAN = 3;
  localparam int NUM_SAMPLES = NUM_PIX * NUM_CHAN;
  localparam int NUM_TAPS = 4;
  localparam int NUM_TEXELS = NUM_SAMPLES * NUM_TAPS;

  // group: three quads side by side, 6x2 pixels
  localparam int GROUP_QUADS = 3;
  localparam int GROUP_PIX = GROUP_QUADS * NUM_PIX;
  localparam int GROUP_WIDTH = 2 * GROUP_QUADS;

  localparam int CTX_W = 3;
  localparam int ADDR_W = 40;
  localparam int COORD_W = 12;
  localparam int LSIZE_W = 13;
  localparam int PITCH_W = 16;
  localparam int SID_W = 8;
  localparam int PROT_W = 3;
  localparam int TAG_W = 16;
  localparam int MAX_PANEL = 2160;

  // number formats
  localparam int POS_W = 26;
  localparam int POS_FRAC = 12;
  localparam int HCOEF_W = 32;
  localparam int XT_W = 42;
  localparam int WF_W = 59;
  localparam int UV_W = 26;
  localparam int UV_FRAC = 10;
  localparam int RECIP_W = 24;
  localparam int WEIGHT_W = 10;
  localparam int CH_W = 10;
  localparam int PIX_W = NUM_CHAN * CH_W;
  localparam int RGBA_W = 4 * CH_W;
  localparam int COMP_FRAC_W = 4;
  localparam int COMP_CH_W = CH_W + COMP_FRAC_W;
  localparam int COMP_PIX_W = NUM_CHAN * COMP_CH_W;
  localparam int TEXEL_W = 32;

  // AXI
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ID_W = 4;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXIS_DATA_W = 64;
  localparam int AXIS_PIX = 2;

  // cache geometry
  localparam int LINE_BYTES = 64;
  localparam int TC_BANKS = 16;
  localparam int TC_SETS = 256;
  localparam int TC_WAYS = 8;
  localparam int TC_MSHRS = 128;
  localparam int TC_RT_POOL = 512;

  // display
  localparam int LINE_FIFO_LINES = 8;
  localparam int SLICE_LINES = 16;
  localparam int SKIP_W = 3;
  localparam int TILE_PIX = 16;

  // writeback staging entries per context, and the entries freed in one cycle
  localparam int WB_STAGE_QUADS = 128;
  localparam int WB_STAGE_FREE_W = $clog2(WB_STAGE_QUADS + 2);

  // binding and pose banks per eye: two for the display, then the writeback captures
  localparam int NUM_CAPTURE = 2;
  localparam int CAPTURE_W = $clog2(NUM_CAPTURE);
  localparam int SET_BANKS = 2 + NUM_CAPTURE;
  localparam int SET_BANK_W = $clog2(SET_BANKS);

  // read clients
  typedef enum logic [1:0] {
    RD_CLIENT_TCACHE = 2'd0,
    RD_CLIENT_MESH   = 2'd1,
    RD_CLIENT_CTXQ   = 2'd2
  } rd_client_e;

  typedef enum logic [2:0] {
    FMT_RGBA8   = 3'd0,
    FMT_RGB10A2 = 3'd1,
    FMT_YUV420  = 3'd2
  } fmt_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [3:0] {
    FAULT_NONE        = 4'd0,
    FAULT_RD_SLVERR   = 4'd1,
    FAULT_RD_DECERR   = 4'd2,
    FAULT_WR_SLVERR   = 4'd3,
    FAULT_WR_DECERR   = 4'd4,
    FAULT_DESC        = 4'd5,
    FAULT_WD_READ     = 4'd6,
    FAULT_WD_JOB      = 4'd7
  } fault_code_e;

  typedef enum logic [3:0] {
    DESC_ERR_NONE     = 4'd0,
    DESC_ERR_KIND     = 4'd1,
    DESC_ERR_RESERVED = 4'd2,
    DESC_ERR_ALIGN    = 4'd3,
    DESC_ERR_SIZE     = 4'd4,
    DESC_ERR_FORMAT   = 4'd5,
    DESC_ERR_READ     = 4'd6
  } desc_err_e;

  localparam logic [7:0] DESC_KIND_WRITEBACK = 8'd1;

  // global configuration
  typedef struct packed {
    logic signed [7:0] k22;
    logic signed [7:0] k21;
    logic signed [7:0] k20;
    logic signed [7:0] k12;
    logic signed [7:0] k11;
    logic signed [7:0] k10;
    logic signed [7:0] k02;
    logic signed [7:0] k01;
    logic signed [7:0] k00;
    logic [3:0]        shift;
    logic              enable;
  } sharp_cfg_t;

  typedef struct packed {
    logic signed [8:0][15:0] coef;
    logic [CH_W-1:0]         y_offset;
    logic [CH_W-1:0]         c_offset;
    logic                    site_x;
    logic                    site_y;
  } yuv_cfg_t;

  typedef struct packed {
    logic                       engine_en;
    logic [NUM_EYES-1:0]        eye_en;
    logic                       layout_sbs;
    logic [COORD_W-1:0]         width;
    logic [COORD_W-1:0]         height;
    logic [3:0]                 lead_target;
    logic [11:0]                cycles_per_us;
    logic [15:0]                be_quantum;
    logic signed [31:0]         w_thresh;
    logic                       disp_secure;
    logic [PIX_W-1:0]           underrun_color;
    logic [NUM_EYES-1:0][PIX_W-1:0] bg_color;
    logic [7:0]                 be_mshr_max;
    sharp_cfg_t [NUM_EYES-1:0]  sharp;
    yuv_cfg_t                   yuv;
  } glb_cfg_t;

  // context policy
  typedef struct packed {
    logic               open;
    logic               be_class;
    logic               secure;
    logic [7:0]         weight;
    logic [7:0]         way_mask;
    logic [SID_W-1:0]   sid;
    logic [PROT_W-1:0]  prot;
    logic [15:0]        rate;
    logic [15:0]        depth;
    logic [7:0]         out_cap;
    logic [7:0]         mshr_cap;
    logic [31:0]        fill;
    logic [15:0]        watchdog_us;
  } ctx_cfg_t;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [3:0]        size_log2;
    logic [15:0]       prod;
  } ring_cfg_t;

  // layer binding, one per eye, bank and layer
  typedef struct packed {
    logic               enable;
    fmt_e               fmt;
    logic               mesh_mode;
    logic               protect;
    logic [ADDR_W-1:0]  base;
    logic [ADDR_W-1:0]  chroma_base;
    logic [PITCH_W-1:0] pitch;
    logic [LSIZE_W-1:0] width;
    logic [LSIZE_W-1:0] height;
    logic [ADDR_W-1:0]  mesh_base;
    logic [31:0]        border;
    logic [7:0]         surface;
  } bind_t;

  // pose, one per eye, bank and layer
  typedef struct packed {
    logic signed [8:0][HCOEF_W-1:0] h;
    logic [COORD_W-1:0]             x0;
    logic [COORD_W-1:0]             y0;
    logic [COORD_W-1:0]             x1;
    logic [COORD_W-1:0]             y1;
  } pose_t;

  typedef bind_t [NUM_EYES-1:0][SET_BANKS-1:0][NUM_LAYERS-1:0] bind_set_t;
  typedef pose_t [NUM_EYES-1:0][SET_BANKS-1:0][NUM_LAYERS-1:0] pose_set_t;

  // Slot: one layer over one group. A group slot samples the 12 pixels of
  // the group at one position each (sample i is pixel i), and a quad slot
  // samples the three channels of one quad (sample 3p + c). Pixel 4q + p of
  // the group is pixel p of quad q, and quad q starts at column x + 2q.
  // Every slot of a group carries the same live_quads, the quads that leave
  // the filter; first and last mark the group's first and last slots. The
  // first slot issued after skipped row pairs carries their number in skip.
  typedef struct packed {
    logic                 be;
    logic                 eye;
    logic [COORD_W-1:0]   x;
    logic [COORD_W-1:0]   y;
    logic [1:0]           layer;
    logic                 plane;
    logic                 group;
    logic [1:0]           quad;
    logic [GROUP_QUADS-1:0] live_quads;
    logic                 bg;
    logic                 fill;
    logic                 released;
    logic [GROUP_PIX-1:0] mask;
    logic [CTX_W-1:0]     ctx;
    logic [CTX_W-1:0]     owner;
    logic [1:0]           scale;
    logic [TAG_W-1:0]     tag;
    logic                 first;
    logic                 last;
    logic [SET_BANK_W-1:0] pose_bank;
    logic [SET_BANK_W-1:0] bind_bank;
    logic                 sof;
    logic                 eol;
    logic                 eof;
    logic [SKIP_W-1:0]    skip;
  } slot_t;

  // A slot that reads counts toward its context's busy.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic slot_counts_busy(input slot_t slot);
    return slot.be || (!slot.bg && !slot.fill);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic signed [POS_W-1:0] x;
    logic signed [POS_W-1:0] y;
  } pos_t;

  typedef struct packed {
    slot_t                       slot;
    pos_t [NUM_SAMPLES-1:0]      pos;
  } mesh_out_t;

  typedef struct packed {
    logic signed [XT_W-1:0] x;
    logic signed [XT_W-1:0] y;
    logic signed [WF_W-1:0] w;
  } triple_t;

  typedef struct packed {
    slot_t                       slot;
    triple_t [NUM_SAMPLES-1:0]   trip;
  } xform_out_t;

  typedef struct packed {
    logic signed [UV_W-1:0] u;
    logic signed [UV_W-1:0] v;
    logic                   border;
  } uv_t;

  typedef struct packed {
    slot_t                   slot;
    uv_t [NUM_SAMPLES-1:0]   uv;
  } pdiv_out_t;

  // per sample: weights, border and taps outside the plane
  typedef struct packed {
    logic [WEIGHT_W-1:0] fx;
    logic [WEIGHT_W-1:0] fy;
    logic                border;
    logic [NUM_TAPS-1:0] outside;
  } tap_info_t;

  typedef struct packed {
    slot_t                              slot;
    tap_info_t [NUM_SAMPLES-1:0]        info;
    logic [NUM_TEXELS-1:0][TEXEL_W-1:0] texel;
  } tex_out_t;

  // composited quad toward sharpen, four fraction bits per channel
  typedef struct packed {
    logic [COORD_W-1:0]                 x;
    logic [COORD_W-1:0]                 y;
    logic [NUM_PIX-1:0][COMP_PIX_W-1:0] pix;
    logic [NUM_PIX-1:0]                 protect;
    logic                               sof;
    logic                               eol;
    logic                               eof;
    logic [SKIP_W-1:0]                  skip;
  } rt_quad_t;

  // two pixels of rows y-1 and y after sharpen
  typedef struct packed {
    logic [COORD_W-1:0]            x;
    logic [COORD_W-1:0]            y;
    logic [1:0]                    row_valid;
    logic [NUM_PIX-1:0][PIX_W-1:0] pix;
    logic [NUM_PIX-1:0]            protect;
    logic                          eof;
    logic [SKIP_W-1:0]             skip;
  } sharp_out_t;

  // composited quad toward writeback
  typedef struct packed {
    logic [CTX_W-1:0]               ctx;
    logic [TAG_W-1:0]               tag;
    logic [COORD_W-1:0]             x;
    logic [COORD_W-1:0]             y;
    logic [NUM_PIX-1:0]             mask;
    logic [NUM_PIX-1:0][RGBA_W-1:0] pix;
    logic [NUM_PIX-1:0]             protect;
    logic                           eof;
  } be_quad_t;

  // writeback job from a descriptor
  typedef struct packed {
    logic               valid;
    logic               eye;
    logic [1:0]         scale;
    fmt_e               fmt;
    logic [ADDR_W-1:0]  dst;
    logic [23:0]        pitch;
    logic [TAG_W-1:0]   tag;
  } job_t;

  // mesh prefetch of one slice
  typedef struct packed {
    logic       eye;
    logic [7:0] slice;
    logic       bank;
  } pf_req_t;

  // vertex fetch of one writeback tile into a tile entry
  localparam int NUM_VTX_TILES = 2;
  localparam int VTX_ENTRY_W = $clog2(NUM_VTX_TILES);
  localparam int TILE_INDEX_W = COORD_W - 4;

  typedef struct packed {
    logic                    eye;
    logic [SET_BANK_W-1:0]   bind_bank;
    logic [CTX_W-1:0]        ctx;
    logic [1:0]              scale;
    logic [TILE_INDEX_W-1:0] tile_x;
    logic [TILE_INDEX_W-1:0] tile_y;
  } vtx_tile_t;

  typedef struct packed {
    logic [VTX_ENTRY_W-1:0] entry;
    vtx_tile_t              tile;
    logic [NUM_LAYERS-1:0]  cleared;
  } vtx_req_t;

  // slot-owner table entry
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
  } owner_t;

  // read client request and response
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [3:0]        len;
    logic [CTX_W-1:0]  ctx;
    logic              rt;
    logic [7:0]        tag;
  } rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [7:0]            tag;
    logic [CTX_W-1:0]      ctx;
    axi_resp_e             resp;
    logic                  last;
  } rd_rsp_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    axi_resp_e         resp;
    logic [ADDR_W-1:0] addr;
  } bus_err_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    desc_err_e        code;
  } desc_err_t;

  typedef struct packed {
    fault_code_e       code;
    desc_err_e         desc;
    logic [ADDR_W-1:0] addr;
  } fault_info_t;

  // RGBA8 to 10 bits per channel
  function automatic logic [CH_W-1:0] expand8(input logic [7:0] c);
    return {c, c[7:6]};
  endfunction

endpackage
