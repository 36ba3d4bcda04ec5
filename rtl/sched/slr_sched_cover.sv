// Quad coverage stage

module slr_sched_cover
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_adv,
    input  logic                                           i_valid,
    input  quad_t                                          i_quad,
    // shared pose and binding structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pose_set_t                                      i_pose,
    input  bind_set_t                                      i_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  owner_t    [NUM_SLOTS_BIND-1:0]                 i_slot_owner,
    input  ctx_cfg_t  [       NUM_CTX-1:0]                 i_ctx_cfg,
    input  logic      [       NUM_CTX-1:0]                 i_ctx_halted,
    input  logic      [       NUM_CTX-1:0]                 i_ctx_drain,
    output logic                                           o_valid,
    output cover_t                                         o_cover,
    output logic      [    SLOT_CNT_W-1:0]                 o_count,
    output logic      [       NUM_CTX-1:0][SLOT_CNT_W-1:0] o_ctx_inc
);

  logic   [    NUM_LAYERS-1:0][   NUM_PIX-1:0] mask;
  logic   [    NUM_LAYERS-1:0][     CTX_W-1:0] owner;
  logic   [    NUM_LAYERS-1:0]                 fill;
  logic   [SLOTS_PER_QUAD-1:0]                 slots;
  logic   [    SLOT_CNT_W-1:0]                 count;
  logic   [       NUM_CTX-1:0][SLOT_CNT_W-1:0] ctx_inc;
  logic                                        job_secure;
  cover_t                                      cover_nxt;
  logic                                        valid_r;
  cover_t                                      cover_r;
  logic   [       NUM_CTX-1:0][SLOT_CNT_W-1:0] ctx_inc_r;
  logic   [    SLOT_CNT_W-1:0]                 count_r;

  assign job_secure = i_ctx_cfg[i_quad.ctx].secure;

  // test each layer rectangle at the four sample pixels
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic   [COORD_W-1:0] x0;
      logic   [COORD_W-1:0] x1;
      logic   [COORD_W-1:0] y0;
      logic   [COORD_W-1:0] y1;
      logic                 enable;
      logic                 protect;
      logic                 yuv;
      owner_t               slot_owner;
      logic                 col0_in;
      logic                 col1_in;
      logic                 row0_in;
      logic                 row1_in;
      logic                 shown;

      x0 = i_pose[i_quad.eye][i_quad.pose_bank][l].x0;
      x1 = i_pose[i_quad.eye][i_quad.pose_bank][l].x1;
      y0 = i_pose[i_quad.eye][i_quad.pose_bank][l].y0;
      y1 = i_pose[i_quad.eye][i_quad.pose_bank][l].y1;
      enable = i_bind[i_quad.eye][i_quad.bind_bank][l].enable;
      protect = i_bind[i_quad.eye][i_quad.bind_bank][l].protect;
      yuv = (i_bind[i_quad.eye][i_quad.bind_bank][l].fmt == FMT_YUV420);
      slot_owner = i_slot_owner[NUM_LAYERS*int'(i_quad.eye)+l];
      col0_in = (i_quad.col0 >= x0) && (i_quad.col0 < x1);
      col1_in = (i_quad.col1 >= x0) && (i_quad.col1 < x1);
      row0_in = (i_quad.row0 >= y0) && (i_quad.row0 < y1);
      row1_in = (i_quad.row1 >= y0) && (i_quad.row1 < y1);
      shown = slot_owner.valid && enable;

      mask[l] = {col1_in && row1_in, col0_in && row1_in, col1_in && row0_in, col0_in && row0_in}
                & i_quad.pix_mask & {NUM_PIX{shown}};
      owner[l] = slot_owner.ctx;
      fill[l] = i_ctx_halted[slot_owner.ctx] || i_ctx_drain[slot_owner.ctx]
                || (i_quad.be && protect && !job_secure);
      slots[2*l] = (mask[l] != '0);
      slots[2*l+1] = (mask[l] != '0) && yuv;
    end
  end

  // count slots, overall and per owning context
  always_comb begin
    count = '0;
    for (int k = 0; k < SLOTS_PER_QUAD; k++) begin
      count = count + SLOT_CNT_W'(slots[k]);
    end
    if (slots == '0) begin
      count = SLOT_CNT_W'(1);
    end

    ctx_inc = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_quad.be) begin
        ctx_inc[c] = (int'(i_quad.ctx) == c) ? count : '0;
      end else begin
        for (int k = 0; k < SLOTS_PER_QUAD; k++) begin
          if (slots[k] && !fill[k/2] && (int'(owner[k/2]) == c)) begin
            ctx_inc[c] = ctx_inc[c] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    cover_nxt.quad  = i_quad;
    cover_nxt.mask  = mask;
    cover_nxt.owner = owner;
    cover_nxt.fill  = fill;
    cover_nxt.slots = slots;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_adv) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      cover_r   <= cover_nxt;
      count_r   <= count;
      ctx_inc_r <= ctx_inc;
    end
  end

  assign o_valid = valid_r;
  assign o_cover = cover_r;
  assign o_count = count_r;
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_inc[c] = valid_r ? ctx_inc_r[c] : '0;
    end
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> (count_r != '0) && (int'(count_r) <= SLOTS_PER_QUAD));
`endif

endmodule
