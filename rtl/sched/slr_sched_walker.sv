// Group walker of row pairs and writeback tiles

module slr_sched_walker
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // shared configuration struct, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                                  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   COORD_W-1:0]                 i_width_next,
    input  job_t     [   NUM_CTX-1:0]                 i_job,
    input  logic                                      i_adv,
    input  logic                                      i_rt_pick,
    input  logic                                      i_rt_eye,
    input  logic     [  NUM_EYES-1:0][   COORD_W-1:0] i_row_y,
    input  logic     [  NUM_EYES-1:0][    SKIP_W-1:0] i_pair_skip,
    input  logic     [  NUM_EYES-1:0][SET_BANK_W-1:0] i_pair_pose_bank,
    input  logic     [  NUM_EYES-1:0][SET_BANK_W-1:0] i_pair_bind_bank,
    input  logic                                      i_be_pick,
    input  logic     [     CTX_W-1:0]                 i_be_ctx,
    input  logic     [SET_BANK_W-1:0]                 i_be_bank,
    input  logic     [   NUM_CTX-1:0]                 i_runnable,
    input  logic     [   NUM_CTX-1:0]                 i_can_issue,
    input  logic                                      i_tile_ready,
    output be_pos_t                                   o_tile,
    output logic                                      o_next_valid,
    output be_pos_t                                   o_next,
    output logic                                      o_decide,
    output logic                                      o_rt_unit,
    output logic     [LIVE_CNT_W-1:0]                 o_rt_quads,
    output logic                                      o_gen,
    output logic                                      o_gen_be,
    output logic                                      o_gen_eye,
    output logic     [     CTX_W-1:0]                 o_gen_ctx,
    output logic     [LIVE_CNT_W-1:0]                 o_gen_quads,
    output logic                                      o_gen_job_end,
    output logic     [   NUM_CTX-1:0]                 o_be_done,
    output logic                                      o_valid,
    output group_t                                    o_group,
    output sample_t                                   o_sample
);

  localparam logic [COORD_W-1:0] GROUP_STEP = COORD_W'(GROUP_WIDTH);
  localparam logic [COORD_W-1:0] ROW_STEP = COORD_W'(2);

  // live quads of a display group at column x
  function automatic logic [GROUP_QUADS-1:0] rt_live(logic [COORD_W-1:0] x,
                                                     logic [COORD_W-1:0] width);
    logic [GROUP_QUADS-1:0] live;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      live[q] = (x + COORD_W'(2 * q) < width);
    end
    return live;
  endfunction

  // current work unit
  logic                                  unit_active_r;
  logic                                  unit_be_r;
  logic                                  unit_eye_r;
  logic    [     CTX_W-1:0]              unit_ctx_r;
  logic    [           1:0]              unit_scale_r;
  logic    [     TAG_W-1:0]              unit_tag_r;
  logic    [SET_BANK_W-1:0]              unit_pose_bank_r;
  logic    [SET_BANK_W-1:0]              unit_bind_bank_r;
  logic    [    SKIP_W-1:0]              unit_skip_r;
  logic    [   COORD_W-1:0]              rt_x_r;
  logic    [   COORD_W-1:0]              rt_y_r;
  logic    [   COORD_W-1:0]              rt_x_nxt;
  logic    [LIVE_CNT_W-1:0]              rt_quads_r;

  // per-context job walk and sizes
  be_pos_t [   NUM_CTX-1:0]              be_pos_r;
  logic    [   NUM_CTX-1:0]              be_done_r;
  logic    [   NUM_CTX-1:0][COORD_W-1:0] dst_w_r;
  logic    [   NUM_CTX-1:0][COORD_W-1:0] dst_h_r;
  logic    [   NUM_CTX-1:0][ TILE_W-1:0] last_tile_x_r;
  logic    [   NUM_CTX-1:0][ TILE_W-1:0] last_tile_y_r;
  logic    [   NUM_CTX-1:0][        1:0] last_group_x_r;
  logic    [   NUM_CTX-1:0][        2:0] last_row_r;

  // walk terms
  be_pos_t                               pos;
  be_pos_t                               pos_nxt;
  logic    [           1:0]              last_group_x;
  logic    [           2:0]              last_row;
  logic                                  tile_end;
  logic                                  job_end;
  logic                                  be_can_gen;
  logic                                  rt_last;
  logic                                  unit_end;
  logic    [   COORD_W-1:0]              dst_x;
  logic    [   COORD_W-1:0]              dst_y;
  group_t                                group_nxt;
  sample_t                               sample_nxt;
  logic                                  valid_r;
  group_t                                group_r;
  sample_t                               sample_r;

  // walk the current writeback tile in groups, left to right, then down
  always_comb begin
    pos = be_pos_r[unit_ctx_r];
    last_group_x = (pos.tile_x == last_tile_x_r[unit_ctx_r]) ? last_group_x_r[unit_ctx_r] : 2'd2;
    last_row = (pos.tile_y == last_tile_y_r[unit_ctx_r]) ? last_row_r[unit_ctx_r] : 3'd7;
    tile_end = (pos.group_x == last_group_x) && (pos.row == last_row);
    job_end = tile_end && (pos.tile_x == last_tile_x_r[unit_ctx_r])
              && (pos.tile_y == last_tile_y_r[unit_ctx_r]);
    dst_x = {pos.tile_x, 4'd0} + COORD_W'({pos.group_x, 2'b00}) + COORD_W'({pos.group_x, 1'b0});
    dst_y = {pos.tile_y, pos.row, 1'b0};
    be_can_gen = i_runnable[unit_ctx_r] && i_can_issue[unit_ctx_r] && i_tile_ready;

    pos_nxt = pos;
    if (pos.group_x != last_group_x) begin
      pos_nxt.group_x = pos.group_x + 1'b1;
    end else begin
      pos_nxt.group_x = '0;
      if (pos.row != last_row) begin
        pos_nxt.row = pos.row + 1'b1;
      end else begin
        pos_nxt.row = '0;
        if (pos.tile_x != last_tile_x_r[unit_ctx_r]) begin
          pos_nxt.tile_x = pos.tile_x + 1'b1;
        end else begin
          pos_nxt.tile_x = '0;
          pos_nxt.tile_y = pos.tile_y + 1'b1;
        end
      end
    end
  end

  // tile after the current one, for its vertex fetch
  always_comb begin
    o_tile = pos;
    o_next = '0;
    o_next_valid = !((pos.tile_x == last_tile_x_r[unit_ctx_r])
                     && (pos.tile_y == last_tile_y_r[unit_ctx_r]));
    if (pos.tile_x != last_tile_x_r[unit_ctx_r]) begin
      o_next.tile_x = pos.tile_x + 1'b1;
      o_next.tile_y = pos.tile_y;
    end else begin
      o_next.tile_y = pos.tile_y + 1'b1;
    end
  end

  assign rt_last = (rt_x_r + GROUP_STEP >= i_glb.width);

  // step the current unit
  always_comb begin
    o_gen = i_adv && unit_active_r && (!unit_be_r || be_can_gen);
    unit_end = i_adv && unit_active_r && (unit_be_r ? (!be_can_gen || tile_end) : rt_last);
    o_decide = i_adv && (!unit_active_r || unit_end);
  end

  // build the next group
  always_comb begin
    logic               in_tile;
    logic [COORD_W+3:0] scaled;

    in_tile = 1'b1;
    scaled = '0;
    group_nxt = '0;
    sample_nxt = '0;
    group_nxt.be = unit_be_r;
    group_nxt.eye = unit_eye_r;
    group_nxt.pose_bank = unit_pose_bank_r;
    group_nxt.bind_bank = unit_bind_bank_r;
    if (unit_be_r) begin
      group_nxt.x = dst_x;
      group_nxt.y = dst_y;
      group_nxt.scale = unit_scale_r;
      group_nxt.ctx = unit_ctx_r;
      group_nxt.tag = unit_tag_r;
      group_nxt.eof = job_end;

      // The third quad of the third group would start on the next tile.
      for (int q = 0; q < GROUP_QUADS; q++) begin
        in_tile = !((pos.group_x == 2'd2) && (q == GROUP_QUADS - 1));
        group_nxt.live_quads[q] = in_tile && (dst_x + COORD_W'(2 * q) < dst_w_r[unit_ctx_r])
                                  && (dst_y < dst_h_r[unit_ctx_r]);
        for (int p = 0; p < NUM_PIX; p++) begin
          group_nxt.pix_mask[NUM_PIX*q+p] = in_tile
              && (dst_x + COORD_W'(2 * q + p % 2) < dst_w_r[unit_ctx_r])
              && (dst_y + COORD_W'(p / 2) < dst_h_r[unit_ctx_r]);
        end
      end

      // panel sample points of each destination column and row
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        scaled = {3'd0, dst_x + COORD_W'(j), 1'b1} << unit_scale_r;
        sample_nxt.col[j] = COORD_W'(scaled >> 1);
      end
      for (int r = 0; r < 2; r++) begin
        scaled = {3'd0, dst_y[COORD_W-1:1], r[0], 1'b1} << unit_scale_r;
        sample_nxt.row[r] = COORD_W'(scaled >> 1);
      end
    end else begin
      group_nxt.x = rt_x_r;
      group_nxt.y = rt_y_r;
      group_nxt.sof = (rt_x_r == '0) && (rt_y_r == '0);
      group_nxt.eol = rt_last;
      group_nxt.eof = rt_last && (rt_y_r + ROW_STEP >= i_glb.height);
      group_nxt.skip = (rt_x_r == '0) ? unit_skip_r : '0;
      group_nxt.live_quads = rt_live(rt_x_r, i_glb.width);
      for (int q = 0; q < GROUP_QUADS; q++) begin
        group_nxt.pix_mask[NUM_PIX*q+:NUM_PIX] = {NUM_PIX{group_nxt.live_quads[q]}};
      end
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        sample_nxt.col[j] = rt_x_r + COORD_W'(j);
      end
      sample_nxt.row[0] = rt_y_r;
      sample_nxt.row[1] = {rt_y_r[COORD_W-1:1], 1'b1};
    end
  end

  // Count the live quads of the next display group ahead, from the column
  // and the width the registers take, because the pacing check of the pose
  // flip cannot wait for the compares.
  always_comb begin
    rt_x_nxt = rt_x_r;
    if (o_gen && !unit_be_r) begin
      rt_x_nxt = rt_x_r + GROUP_STEP;
    end
    if (o_decide && i_rt_pick) begin
      rt_x_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_quads_r <= '0;
    end else begin
      rt_quads_r <= live_count(rt_live(rt_x_nxt, i_width_next));
    end
  end

  assign o_rt_unit = unit_active_r && !unit_be_r;
  assign o_rt_quads = rt_quads_r;
  assign o_gen_be = unit_be_r;
  assign o_gen_eye = unit_eye_r;
  assign o_gen_ctx = unit_ctx_r;
  assign o_gen_quads = live_count(group_nxt.live_quads);
  assign o_gen_job_end = unit_be_r && job_end;

  // stage 0 and the work unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      unit_active_r <= 1'b0;
      unit_be_r <= 1'b0;
      unit_eye_r <= 1'b0;
      unit_ctx_r <= '0;
      unit_scale_r <= '0;
      unit_tag_r <= '0;
      unit_pose_bank_r <= '0;
      unit_bind_bank_r <= '0;
      unit_skip_r <= '0;
      rt_x_r <= '0;
      rt_y_r <= '0;
    end else if (i_adv) begin
      valid_r <= o_gen;
      if (o_gen && !unit_be_r) begin
        rt_x_r <= rt_x_r + GROUP_STEP;
      end
      if (o_decide) begin
        unit_active_r <= i_rt_pick || i_be_pick;
        if (i_rt_pick) begin
          unit_be_r <= 1'b0;
          unit_eye_r <= i_rt_eye;
          rt_x_r <= '0;
          rt_y_r <= i_row_y[i_rt_eye];
          unit_pose_bank_r <= i_pair_pose_bank[i_rt_eye];
          unit_bind_bank_r <= i_pair_bind_bank[i_rt_eye];
          unit_skip_r <= i_pair_skip[i_rt_eye];
        end else if (i_be_pick) begin
          unit_be_r <= 1'b1;
          unit_ctx_r <= i_be_ctx;
          unit_eye_r <= i_job[i_be_ctx].eye;
          unit_scale_r <= i_job[i_be_ctx].scale;
          unit_tag_r <= i_job[i_be_ctx].tag;
          unit_pose_bank_r <= i_be_bank;
          unit_bind_bank_r <= i_be_bank;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      group_r  <= group_nxt;
      sample_r <= sample_nxt;
    end
  end

  assign o_valid  = valid_r;
  assign o_group  = group_r;
  assign o_sample = sample_r;

  // job positions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      be_pos_r  <= '0;
      be_done_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!i_job[c].valid) begin
          be_pos_r[c]  <= '0;
          be_done_r[c] <= 1'b0;
        end else if (o_gen && unit_be_r && (int'(unit_ctx_r) == c)) begin
          be_pos_r[c] <= pos_nxt;
          if (job_end) begin
            be_done_r[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign o_be_done = be_done_r;

  // Size each job's tiles from its scaled image. A last tile of 14 or 16
  // pixels takes three groups, 8 to 12 two and up to 6 one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dst_w_r <= '0;
      dst_h_r <= '0;
      last_tile_x_r <= '0;
      last_tile_y_r <= '0;
      last_group_x_r <= '0;
      last_row_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [COORD_W-1:0] last_col;
        logic [COORD_W-1:0] last_pair;
        last_col  = (i_glb.width >> i_job[c].scale) - 1'b1;
        last_pair = (i_glb.height >> ({1'b0, i_job[c].scale} + 3'd1)) - 1'b1;
        dst_w_r[c] <= i_glb.width >> i_job[c].scale;
        dst_h_r[c] <= i_glb.height >> i_job[c].scale;
        last_tile_x_r[c] <= TILE_W'(last_col >> 4);
        last_tile_y_r[c] <= TILE_W'(last_pair >> 3);
        last_row_r[c] <= last_pair[2:0];
        if (last_col[3:0] >= 4'd12) begin
          last_group_x_r[c] <= 2'd2;
        end else if (last_col[3:0] >= 4'd6) begin
          last_group_x_r[c] <= 2'd1;
        end else begin
          last_group_x_r[c] <= 2'd0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_unit_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen |-> unit_active_r);
  a_rt_quads_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rt_quads_r == live_count(rt_live(rt_x_r, i_glb.width)));
  a_gen_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen |-> (group_nxt.live_quads != '0));
`endif

endmodule
