// Filter and composite types

package slr_filt_pkg;

  import slr_pkg::*;

  // Lanes of a filtered sample. A group slot filters R, G, B and A, and a quad
  // slot or a YUV plane only lanes 0 and 3.
  localparam int NUM_LANES = 4;
  localparam int LANE_COLOR = 0;
  localparam int LANE_ALPHA = 3;
  localparam int CHAN_A = 3;
  localparam int GROUP_CHAN = GROUP_PIX * NUM_CHAN;

  // Bilinear filter as two steps of t0 + f (t1 - t0), each a product of
  // the 10-bit fraction split into two halves.
  localparam int WGT_LO_W = WEIGHT_W / 2;
  localparam int WGT_HI_W = WEIGHT_W - WGT_LO_W;
  localparam int TAP_DIFF_W = CH_W + 1;
  localparam int HPART_W = WGT_HI_W + TAP_DIFF_W;
  localparam int ROW_W = CH_W + WEIGHT_W;
  localparam int ROW_DIFF_W = ROW_W + 1;
  localparam int VPART_W = WGT_HI_W + ROW_DIFF_W;
  localparam int FSUM_W = ROW_W + WEIGHT_W + 1;
  localparam int FRAC_W = COMP_FRAC_W;
  localparam int FCH_W = COMP_CH_W;
  localparam int FILT_SHIFT = 2 * WEIGHT_W - FRAC_W;

  // colour matrix
  localparam int COEF_W = 16;
  localparam int YUV_DIFF_W = FCH_W + 1;
  localparam int YUV_PROD_W = COEF_W + YUV_DIFF_W;
  localparam int YUV_SUM_W = YUV_PROD_W + 2;
  localparam int YUV_SHIFT = CH_W + FRAC_W;

  // blend
  localparam int SPLIT_W = FCH_W / 2;
  localparam int PART_W = FCH_W + SPLIT_W;
  localparam int PROD_W = 2 * FCH_W;
  localparam int BIAS_W = PROD_W - FRAC_W;
  localparam int BLEND_ROUND = (1 << (FRAC_W - 1)) + (1 << (CH_W + FRAC_W - 1));
  localparam int BLEND_STEPS = 4;
  localparam int COMP_STAGES = NUM_LAYERS * BLEND_STEPS;

  localparam logic [CH_W-1:0] CH_MAX = {CH_W{1'b1}};
  localparam logic [FCH_W-1:0] FCH_MAX = {CH_MAX, FRAC_W'(0)};

  typedef logic [CH_W-1:0] chan_t;

  // component with four fraction bits
  typedef logic [FCH_W-1:0] fchan_t;

  // R, G, B, A
  typedef chan_t [3:0] rgba_t;

  typedef struct packed {
    logic [WEIGHT_W-1:0] fx;
    logic [WEIGHT_W-1:0] fy;
  } weight_t;

  // partial products of the filter
  typedef logic signed [HPART_W-1:0] hpart_t;
  typedef logic signed [VPART_W-1:0] vpart_t;

  // quads waiting to blend, one group's worth
  localparam int QUAD_W = $clog2(GROUP_QUADS);
  localparam int QUEUE_QUADS = GROUP_QUADS;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_QUADS);
  localparam int QUEUE_CNT_W = $clog2(QUEUE_QUADS + 1);
  localparam int QUEUE_SUM_W = $clog2(2 * QUEUE_QUADS);

  // slot attributes carried through the filter
  typedef struct packed {
    slot_t                  slot;
    logic                   yuv_luma;
    logic                   yuv_chroma;
    logic                   contrib;
    logic                   protect;
    logic                   be_protect;
    rgba_t                  border;
    logic [NUM_SAMPLES-1:0] smp_border;
  } side_t;

  // one filtered layer of a group, channel 3j + c for pixel j
  typedef struct packed {
    logic [GROUP_PIX-1:0]    mask;
    fchan_t [GROUP_CHAN-1:0] color;
    fchan_t [GROUP_CHAN-1:0] alpha;
  } layer_t;

  // a layer ready to blend, with 16368 - alpha in place of alpha
  typedef struct packed {
    logic                     valid;
    logic [NUM_PIX-1:0]       mask;
    fchan_t [NUM_SAMPLES-1:0] color;
    fchan_t [NUM_SAMPLES-1:0] transp;
  } blend_layer_t;

  typedef struct packed {
    logic               be;
    logic               eye;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    logic [CTX_W-1:0]   ctx;
    logic [TAG_W-1:0]   tag;
    logic [NUM_PIX-1:0] mask;
    logic               sof;
    logic               eol;
    logic               eof;
    logic [SKIP_W-1:0]  skip;
  } quad_hdr_t;

  // a filtered slot on its way to the collector
  typedef struct packed {
    side_t                side;
    layer_t               layer;
    logic [GROUP_PIX-1:0] protect;
  } slot_rec_t;

  // one layer of a quad waiting to blend
  typedef struct packed {
    logic [NUM_PIX-1:0]       mask;
    fchan_t [NUM_SAMPLES-1:0] color;
    fchan_t [NUM_SAMPLES-1:0] alpha;
  } quad_layer_t;

  typedef struct packed {
    logic               be;
    logic               eye;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
    logic [CTX_W-1:0]   ctx;
    logic [TAG_W-1:0]   tag;
    logic [1:0]         scale;
    logic               sof;
    logic               eol;
    logic               eof;
    logic [SKIP_W-1:0]  skip;
  } queue_hdr_t;

  typedef struct packed {
    queue_hdr_t                   hdr;
    logic [NUM_PIX-1:0]           protect;
    quad_layer_t [NUM_LAYERS-1:0] layer;
  } queue_entry_t;

  // group fields that the output quads need
  typedef struct packed {
    logic                   be;
    logic                   eye;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [CTX_W-1:0]       ctx;
    logic [TAG_W-1:0]       tag;
    logic [1:0]             scale;
    logic [GROUP_QUADS-1:0] live_quads;
    logic                   sof;
    logic                   eol;
    logic                   eof;
    logic [SKIP_W-1:0]      skip;
  } group_hdr_t;

  // fields of a quad that run beside the blend stages
  typedef struct packed {
    quad_hdr_t          hdr;
    logic [NUM_PIX-1:0] protect;
  } comp_t;

  typedef struct packed {
    quad_hdr_t                          hdr;
    logic [NUM_PIX-1:0]                 protect;
    logic [NUM_PIX-1:0][COMP_PIX_W-1:0] pix;
  } out_rec_t;

  function automatic blend_layer_t blend_layer(input quad_layer_t layer);
    blend_layer_t b;
    b.valid = |layer.mask;
    b.mask  = layer.mask;
    b.color = layer.color;
    for (int s = 0; s < NUM_SAMPLES; s++) b.transp[s] = FCH_MAX - layer.alpha[s];
    return b;
  endfunction

  function automatic rgba_t expand_rgba8(input logic [31:0] word);
    rgba_t c;
    for (int k = 0; k < 4; k++) c[k] = expand8(word[8*k+:8]);
    return c;
  endfunction

  // place a colour in the lanes of a group or quad sample
  function automatic chan_t [NUM_LANES-1:0] spread(input rgba_t comp, input logic group,
                                                   input int chan);
    chan_t [NUM_LANES-1:0] lane;
    if (group) begin
      lane = comp;
    end else begin
      lane = '0;
      lane[LANE_COLOR] = comp[chan];
      lane[LANE_ALPHA] = comp[CHAN_A];
    end
    return lane;
  endfunction

  // Unpack one texel into the four lanes. A group slot takes every component
  // of its pixel, a quad slot only component chan and alpha. YUV puts luma or
  // Cb in lane 0 and Cr in lane 3.
  function automatic chan_t [NUM_LANES-1:0] unpack(input fmt_e fmt, input logic group,
                                                   input int chan, input logic [TEXEL_W-1:0] texel);
    rgba_t comp;
    logic  whole;
    whole = group;
    case (fmt)
      FMT_RGB10A2: begin
        for (int k = 0; k < NUM_CHAN; k++) comp[k] = texel[CH_W*k+:CH_W];
        comp[CHAN_A] = {5{texel[31:30]}};
      end
      FMT_YUV420: begin
        comp = '0;
        comp[0] = texel[15:6];
        comp[CHAN_A] = texel[31:22];
        whole = 1'b1;
      end
      default: begin
        comp = expand_rgba8(texel);
      end
    endcase
    return spread(comp, whole, chan);
  endfunction

endpackage
