// Pose shadow and banks of one eye

module slr_csr_pose
  import slr_pkg::*;
  import slr_csr_pkg::*;
#(
    parameter logic EYE = 1'b0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  csr_wr_t                                i_wr,
    input  logic    [OFFSET_W-1:0]                 i_rd_offset,
    output logic    [  DATA_W-1:0]                 o_rdata,
    input  logic                                   i_commit,
    input  logic                                   i_mode_pending,
    input  logic                                   i_bind_flip,
    input  logic                                   i_flip,
    input  logic                                   i_capture,
    input  logic    [CAPTURE_W-1:0]                i_capture_bank,
    output pose_t   [SET_BANKS-1:0][NUM_LAYERS-1:0] o_pose,
    output logic                                   o_bank,
    output logic                                   o_pending,
    output logic                                   o_requested
);

  localparam logic [3:0] NUM_H = 4'd9;
  localparam logic [3:0] WORD_RECT0 = 4'd9;
  localparam logic [3:0] WORD_RECT1 = 4'd10;

  pose_t [NUM_LAYERS-1:0]                 shadow_r;
  pose_t [NUM_LAYERS-1:0]                 shadow_nxt;
  pose_t [ SET_BANKS-1:0][NUM_LAYERS-1:0] bank_set;
  logic                                   wr_hit;
  logic  [           1:0]                 wr_layer;
  logic  [           3:0]                 wr_word;
  logic  [NUM_LAYERS-1:0]                 pending;
  pose_t [NUM_LAYERS-1:0]                 staged_r;
  pose_t [NUM_LAYERS-1:0]                 source;
  logic                                   staged_valid_r;
  logic                                   deferred_r;
  logic                                   hold;
  logic                                   defer;
  logic                                   stage;
  logic                                   release_request;
  logic                                   bank_commit;

  // register views of one shadow word
  function automatic logic [DATA_W-1:0] word_view(input pose_t pose, input logic [3:0] word);
    logic [DATA_W-1:0] value;
    value = '0;
    if (word < NUM_H) begin
      value = pose.h[word];
    end else if (word == WORD_RECT0) begin
      value[11:0]  = pose.x0;
      value[27:16] = pose.y0;
    end else if (word == WORD_RECT1) begin
      value[11:0]  = pose.x1;
      value[27:16] = pose.y1;
    end
    return value;
  endfunction

  // decode the shadow write
  assign wr_hit   = i_wr.wr && in_slot_block(i_wr.offset) && i_wr.offset[9] == EYE;
  assign wr_layer = i_wr.offset[7:6];
  assign wr_word  = block_word(i_wr.offset);

  // merge the write into the addressed word
  always_comb begin
    logic [DATA_W-1:0] value;
    shadow_nxt = shadow_r;
    value = merge(word_view(shadow_r[wr_layer], wr_word), i_wr.wdata, i_wr.strb);
    if (wr_hit) begin
      if (wr_word < NUM_H) begin
        shadow_nxt[wr_layer].h[wr_word] = value;
      end else if (wr_word == WORD_RECT0) begin
        shadow_nxt[wr_layer].x0 = value[11:0];
        shadow_nxt[wr_layer].y0 = value[27:16];
      end else if (wr_word == WORD_RECT1) begin
        shadow_nxt[wr_layer].x1 = value[11:0];
        shadow_nxt[wr_layer].y1 = value[27:16];
      end
    end
  end

  // shadow registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // A request made while a binding commit that changes a slot's warp mode
  // or enable is pending waits for the frame commit, so the change and its
  // rectangle start on the same quad. A request in the frame commit cycle
  // is not taken there.
  assign hold = i_mode_pending && !i_bind_flip;
  assign defer = i_commit && hold;
  assign stage = i_bind_flip && deferred_r;
  assign release_request = deferred_r && !i_mode_pending;
  assign bank_commit = i_commit || stage || release_request;

  // The bank flips only at the next slice start, by which time software may
  // have written the shadow again, so keep the copy taken at the frame commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_r <= 1'b0;
      staged_valid_r <= 1'b0;
    end else begin
      if (defer) begin
        deferred_r <= 1'b1;
      end else if (stage || release_request) begin
        deferred_r <= 1'b0;
      end

      if (i_commit && !hold) begin
        staged_valid_r <= 1'b0;
      end else if (stage) begin
        staged_valid_r <= 1'b1;
      end else if (release_request || i_flip) begin
        staged_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage) begin
      staged_r <= shadow_r;
    end
  end

  assign source = staged_valid_r ? staged_r : shadow_r;

  // hold two banks and the pending request
  slr_csr_bank #(
      .WIDTH  ($bits(pose_t)),
      .ENTRIES(NUM_LAYERS)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_shadow      (source),
      .i_commit      ({NUM_LAYERS{bank_commit}}),
      .i_drop        ('0),
      .i_flip        (i_flip),
      .i_capture     (i_capture),
      .i_capture_bank(i_capture_bank),
      .o_set         (bank_set),
      .o_bank        (o_bank),
      .o_pending     (pending)
  );

  // the layers of an eye commit together, a deferred request out of sight
  assign o_pending   = (|pending) && (staged_valid_r || !deferred_r);
  assign o_requested = (|pending) || deferred_r;

  // read the shadow
  always_comb begin
    o_rdata = '0;
    if (in_slot_block(i_rd_offset) && i_rd_offset[9] == EYE) begin
      o_rdata = word_view(shadow_r[i_rd_offset[7:6]], block_word(i_rd_offset));
    end
  end

  assign o_pose = bank_set;

`ifndef SYNTHESIS
  a_flip_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> o_pending);
  a_deferred_has_mode_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_mode_pending |=> !deferred_r);
  a_staged_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_valid_r |-> o_pending);
`endif

endmodule
