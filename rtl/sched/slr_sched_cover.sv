// Group coverage stage

module slr_sched_cover
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_adv,
    input  logic                                           i_valid,
    input  group_t                                         i_group,
    input  sample_t                                        i_sample,
    // shared pose and binding structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pose_set_t                                      i_pose,
    input  bind_set_t                                      i_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  owner_t    [NUM_SLOTS_BIND-1:0]                 i_slot_owner,
    input  logic      [NUM_SLOTS_BIND-1:0][ SET_BANKS-1:0] i_bank_clear,
    input  ctx_cfg_t  [       NUM_CTX-1:0]                 i_ctx_cfg,
    input  logic      [       NUM_CTX-1:0]                 i_ctx_halted,
    input  logic      [       NUM_CTX-1:0]                 i_ctx_drain,
    output logic                                           o_valid,
    output cover_t                                         o_cover,
    output logic      [    SLOT_CNT_W-1:0]                 o_count,
    output logic      [       NUM_CTX-1:0][SLOT_CNT_W-1:0] o_ctx_inc
);

  localparam int LAYER_CNT_W = $clog2(SLOTS_PER_LAYER + 1);

  logic   [NUM_LAYERS-1:0][      GROUP_PIX-1:0] mask;
  logic   [NUM_LAYERS-1:0][          CTX_W-1:0] owner;
  logic   [NUM_LAYERS-1:0]                      fill;
  logic   [NUM_LAYERS-1:0]                      mesh;
  logic   [NUM_LAYERS-1:0][SLOTS_PER_LAYER-1:0] slots;
  logic   [NUM_LAYERS-1:0][    LAYER_CNT_W-1:0] layer_count;
  logic   [SLOT_CNT_W-1:0]                      count;
  logic   [   NUM_CTX-1:0][     SLOT_CNT_W-1:0] ctx_inc;
  logic                                         job_secure;
  cover_t                                       cover_nxt;
  logic                                         valid_r;
  cover_t                                       cover_r;

  assign job_secure = i_ctx_cfg[i_group.ctx].secure;

  // test each layer rectangle at the group's sample columns and rows
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic   [    COORD_W-1:0] x0;
      logic   [    COORD_W-1:0] x1;
      logic   [    COORD_W-1:0] y0;
      logic   [    COORD_W-1:0] y1;
      logic                     enable;
      logic                     protect;
      logic                     yuv;
      owner_t                   slot_owner;
      logic   [GROUP_WIDTH-1:0] col_in;
      logic   [            1:0] row_in;
      logic   [GROUP_QUADS-1:0] quad_in;
      logic                     shown;

      x0 = i_pose[i_group.eye][i_group.pose_bank][l].x0;
      x1 = i_pose[i_group.eye][i_group.pose_bank][l].x1;
      y0 = i_pose[i_group.eye][i_group.pose_bank][l].y0;
      y1 = i_pose[i_group.eye][i_group.pose_bank][l].y1;
      enable = i_bind[i_group.eye][i_group.bind_bank][l].enable
               && !i_bank_clear[NUM_LAYERS*int'(i_group.eye)+l][i_group.bind_bank];
      protect = i_bind[i_group.eye][i_group.bind_bank][l].protect;
      yuv = (i_bind[i_group.eye][i_group.bind_bank][l].fmt == FMT_YUV420);
      mesh[l] = i_bind[i_group.eye][i_group.bind_bank][l].mesh_mode;
      slot_owner = i_slot_owner[NUM_LAYERS*int'(i_group.eye)+l];
      shown = slot_owner.valid && enable;
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        col_in[j] = (i_sample.col[j] >= x0) && (i_sample.col[j] < x1);
      end
      for (int r = 0; r < 2; r++) begin
        row_in[r] = (i_sample.row[r] >= y0) && (i_sample.row[r] < y1);
      end

      // pixel 4q + p of the group sits at column 2q + p % 2 and row p / 2
      for (int q = 0; q < GROUP_QUADS; q++) begin
        for (int p = 0; p < NUM_PIX; p++) begin
          mask[l][NUM_PIX*q+p] = col_in[2*q+p%2] && row_in[p/2] && i_group.pix_mask[NUM_PIX*q+p]
                                 && shown;
        end
        quad_in[q] = (mask[l][NUM_PIX*q+:NUM_PIX] != '0);
      end

      owner[l] = slot_owner.ctx;
      fill[l] = i_ctx_halted[slot_owner.ctx] || i_ctx_drain[slot_owner.ctx]
                || (i_group.be && protect && !job_secure);

      // a mesh layer takes a slot per covered quad, a homography layer one per group
      slots[l] = '0;
      if (mesh[l]) begin
        for (int q = 0; q < GROUP_QUADS; q++) begin
          slots[l][2*q]   = quad_in[q];
          slots[l][2*q+1] = quad_in[q] && yuv;
        end
      end else begin
        slots[l][0] = (quad_in != '0);
        slots[l][1] = (quad_in != '0) && yuv;
      end
    end
  end

  always_comb begin
    cover_nxt.group = i_group;
    cover_nxt.mask  = mask;
    cover_nxt.owner = owner;
    cover_nxt.fill  = fill;
    cover_nxt.mesh  = mesh;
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
      cover_r <= cover_nxt;
    end
  end

  // Count the slots of the registered group, overall and per owning
  // context. Counted before the register, the sums followed the rectangle
  // compares on the pose port and missed its budget.
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_count[l] = '0;
      for (int k = 0; k < SLOTS_PER_LAYER; k++) begin
        layer_count[l] = layer_count[l] + LAYER_CNT_W'(cover_r.slots[l][k]);
      end
    end

    count = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      count = count + SLOT_CNT_W'(layer_count[l]);
    end
    if (cover_r.slots == '0) begin
      count = SLOT_CNT_W'(1);
    end

    ctx_inc = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cover_r.group.be) begin
        ctx_inc[c] = (int'(cover_r.group.ctx) == c) ? count : '0;
      end else begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (!cover_r.fill[l] && (int'(cover_r.owner[l]) == c)) begin
            ctx_inc[c] = ctx_inc[c] + SLOT_CNT_W'(layer_count[l]);
          end
        end
      end
    end
  end

  assign o_valid = valid_r;
  assign o_cover = cover_r;
  assign o_count = count;
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_inc[c] = valid_r ? ctx_inc[c] : '0;
    end
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> (count != '0) && (int'(count) <= SLOTS_PER_GROUP));
  a_live_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> (cover_r.group.live_quads != '0));
`endif

endmodule
