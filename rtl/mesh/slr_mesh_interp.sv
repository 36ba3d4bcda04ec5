// Mesh interpolation of sample positions

module slr_mesh_interp
  import slr_pkg::*;
  import slr_mesh_pkg::*;
(
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    // only the bindings' mesh mode is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bind_set_t                                                          i_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                               i_slot_valid,
    output logic                                                               o_slot_ready,
    input  slot_t                                                              i_slot,
    output logic                                                               o_out_valid,
    input  logic                                                               i_out_ready,
    output mesh_out_t                                                          o_out,
    output logic      [  NUM_VB_RAMS-1:0]                                      o_vb_re,
    output logic      [  NUM_VB_RAMS-1:0][ VB_ADDR_W-1:0]                      o_vb_raddr,
    input  vertex_t   [  NUM_VB_RAMS-1:0]                                      i_vb_rdata,
    output logic      [     NUM_EYES-1:0]                                      o_slice_start,
    input  logic      [NUM_VTX_TILES-1:0]                                      i_vtx_live,
    input  vtx_tile_t [NUM_VTX_TILES-1:0]                                      i_vtx_tile,
    output logic                                                               o_vtx_used,
    output logic      [  VTX_ENTRY_W-1:0]                                      o_vtx_used_entry,
    input  logic      [     NUM_EYES-1:0][           1:0][NUM_LAYERS-1:0]      i_rt_poison,
    input  logic      [     NUM_EYES-1:0][           1:0][NUM_LAYERS-1:0][1:0] i_rt_rows,
    input  logic      [NUM_VTX_TILES-1:0][NUM_LAYERS-1:0]                      i_be_poison
);

  localparam int BLEND_W = VERTEX_VALUE_W + 6;
  localparam int SUM_W = BLEND_W + 6;
  localparam int POINT_W = COORD_W + 4;
  localparam int POS_SHIFT = POS_FRAC - 1;
  localparam int MESH_SHIFT = 14;
  localparam int SCALED_W = SUM_W - MESH_SHIFT;
  localparam logic signed [SCALED_W-1:0] POS_MAX = SCALED_W'((1 << (POS_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] POS_MIN = -SCALED_W'(1 << (POS_W - 1));

  localparam int BLEND_WEIGHT_W = 6;
  localparam int FRAC_W = BLEND_WEIGHT_W - 1;
  localparam int BLEND_ROWS = BLEND_WEIGHT_W + FRAC_W;

  typedef logic [1:0][FRAC_W-1:0] frac_pair_t;
  typedef logic [1:0][BLEND_WEIGHT_W-1:0] weight_pair_t;
  typedef logic [BLEND_ROWS-1:0][BLEND_W-1:0] blend_rows_t;
  typedef logic [BLEND_ROWS-1:0][SUM_W-1:0] sum_rows_t;

  logic advance;
  logic skid_ready;
  logic skid_valid;

  // stage 0: cell, weights and vertex addresses
  logic s0_valid_r;
  slot_t s0_slot_r;
  logic s0_move;
  logic [NUM_EYES-1:0] rd_bank_r;
  logic [1:0] scale;
  logic [COORD_W-1:0] s0_quad_x_r;
  logic s0_slice_first_r;
  logic [VINDEX_W-1:0] cell_i;
  logic [VINDEX_W-1:0] cell_j;
  frac_pair_t frac_x;
  frac_pair_t frac_y;
  logic use_mesh;
  logic slice_start;
  logic vbank;
  vtx_tile_t tile;
  logic [NUM_VTX_TILES-1:0] tile_hit;
  logic [VTX_ENTRY_W-1:0] tile_entry;
  logic poison;
  slot_t s0_out_slot;

  // stage 1: vertex words, partial products along x
  logic s1_valid_r;
  slot_t s1_slot_r;
  logic s1_mesh_r;
  logic s1_odd_i_r;
  logic s1_odd_j_r;
  weight_pair_t s1_weight_left_r;
  frac_pair_t s1_frac_x_r;
  weight_pair_t s1_weight_top_r;
  frac_pair_t s1_frac_y_r;
  blend_rows_t [1:0][1:0][VERTEX_COORDS-1:0] row_rows;
  logic [1:0][1:0][VERTEX_COORDS-1:0][BLEND_W-1:0] row_sum;
  logic [1:0][1:0][VERTEX_COORDS-1:0][BLEND_W-1:0] row_carry;

  // stage 2: sum along x, partial products along y
  logic s2_valid_r;
  slot_t s2_slot_r;
  logic s2_mesh_r;
  weight_pair_t s2_weight_top_r;
  frac_pair_t s2_frac_y_r;
  logic [1:0][1:0][VERTEX_COORDS-1:0][BLEND_W-1:0] s2_sum_r;
  logic [1:0][1:0][VERTEX_COORDS-1:0][BLEND_W-1:0] s2_carry_r;
  sum_rows_t [NUM_PIX-1:0][VERTEX_COORDS-1:0] pix_rows;
  logic [NUM_PIX-1:0][VERTEX_COORDS-1:0][SUM_W-1:0] pix_sum;
  logic [NUM_PIX-1:0][VERTEX_COORDS-1:0][SUM_W-1:0] pix_carry;

  // stage 3: sum along y
  logic s3_valid_r;
  slot_t s3_slot_r;
  logic s3_mesh_r;
  logic [NUM_PIX-1:0][VERTEX_COORDS-1:0][SUM_W-1:0] s3_sum_r;
  logic [NUM_PIX-1:0][VERTEX_COORDS-1:0][SUM_W-1:0] s3_carry_r;

  // stage 4: saturate or take the pixel centre
  logic s4_valid_r;
  slot_t s4_slot_r;
  logic s4_mesh_r;
  logic signed [NUM_PIX-1:0][VERTEX_COORDS-1:0][SCALED_W-1:0] s4_sum_r;
  mesh_out_t out_nxt;

  assign advance = skid_ready;

  // locate the quad's cell; both pixels of a row share it at every scale
  always_comb begin
    logic [POINT_W-1:0] tx0;
    logic [POINT_W-1:0] ty0;
    logic [        4:0] tx1;
    logic [        4:0] ty1;

    scale = s0_slot_r.be ? s0_slot_r.scale : 2'd0;
    tx0 = POINT_W'({s0_quad_x_r, 1'b1}) << scale;
    ty0 = POINT_W'({s0_slot_r.y, 1'b1}) << scale;
    tx1 = {s0_quad_x_r[3:1], 2'b11} << scale;
    ty1 = {s0_slot_r.y[3:1], 2'b11} << scale;
    cell_i = tx0[POINT_W-1:CELL_LOG2+1];
    cell_j = ty0[POINT_W-1:CELL_LOG2+1];
    frac_x = {tx1, tx0[4:0]};
    frac_y = {ty1, ty0[4:0]};

    // Leave the enable bit out, because a slot cleared by an owner change
    // loses it while quads issued before the change are still in flight.
    use_mesh = !s0_slot_r.group && !s0_slot_r.bg && !s0_slot_r.fill
               && i_bind[s0_slot_r.eye][s0_slot_r.bind_bank][s0_slot_r.layer].mesh_mode;
    slice_start = s0_slice_first_r;
    vbank = slice_start ? !rd_bank_r[s0_slot_r.eye] : rd_bank_r[s0_slot_r.eye];

    tile.eye = s0_slot_r.eye;
    tile.bind_bank = s0_slot_r.bind_bank;
    tile.ctx = s0_slot_r.ctx;
    tile.scale = s0_slot_r.scale;
    tile.tile_x = s0_slot_r.x[COORD_W-1:CELL_LOG2];
    tile.tile_y = s0_slot_r.y[COORD_W-1:CELL_LOG2];

    // find the tile entry of a writeback slot
    tile_entry = '0;
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      tile_hit[k] = i_vtx_live[k] && (i_vtx_tile[k] == tile);
      if (tile_hit[k]) begin
        tile_entry = VTX_ENTRY_W'(k);
      end
    end

    poison = s0_slot_r.be ? i_be_poison[tile_entry][s0_slot_r.layer]
                          : i_rt_poison[s0_slot_r.eye][vbank][s0_slot_r.layer];
    s0_out_slot = s0_slot_r;
    s0_out_slot.released = s0_slot_r.released || (use_mesh && poison);
  end

  // vertex addresses; RAM {row parity, column parity} gets exactly one corner
  always_comb begin
    logic [VINDEX_W-2:0] first_half_i;
    logic [VINDEX_W-2:0] first_half_j;
    first_half_i = (VINDEX_W - 1)'((VINDEX_W'(tile.tile_x) << scale) >> 1);
    first_half_j = (VINDEX_W - 1)'((VINDEX_W'(tile.tile_y) << scale) >> 1);
    for (int r = 0; r < NUM_VB_RAMS; r++) begin
      logic [VINDEX_W-2:0] half_i;
      logic [VINDEX_W-2:0] half_j;
      half_i = (VINDEX_W - 1)'((cell_i + VINDEX_W'(r[0] ^ cell_i[0])) >> 1);
      half_j = (VINDEX_W - 1)'((cell_j + VINDEX_W'(r[1] ^ cell_j[0])) >> 1);
      if (s0_slot_r.be) begin
        half_i = half_i - first_half_i;
        half_j = half_j - first_half_j;
        if (half_i > (VINDEX_W - 1)'(BE_SIDE - 1)) begin
          half_i = (VINDEX_W - 1)'(BE_SIDE - 1);
        end
        if (half_j > (VINDEX_W - 1)'(BE_SIDE - 1)) begin
          half_j = (VINDEX_W - 1)'(BE_SIDE - 1);
        end
        o_vb_raddr[r] = be_row(tile_entry, s0_slot_r.layer, 3'(half_j)) + VB_ADDR_W'(half_i);
      end else begin
        if (half_i > (VINDEX_W - 1)'(HALF_ROW - 1)) begin
          half_i = (VINDEX_W - 1)'(HALF_ROW - 1);
        end
        o_vb_raddr[r] = rt_region(s0_slot_r.eye, i_rt_rows[s0_slot_r.eye][vbank][s0_slot_r.layer][
                                  r[1]], s0_slot_r.layer) + VB_ADDR_W'(half_i);
      end
    end
  end

  assign s0_move = s0_valid_r && advance && i_rst_n;
  assign o_slot_ready = i_rst_n && (!s0_valid_r || s0_move);
  assign o_vb_re = {NUM_VB_RAMS{s0_move}};

  // hand each writeback slot's entry back as the slot leaves
  assign o_vtx_used = s0_move && s0_slot_r.be && (tile_hit != '0);
  assign o_vtx_used_entry = tile_entry;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      o_slice_start[e] = s0_move && slice_start && (s0_slot_r.eye == e[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      rd_bank_r  <= '1;
    end else begin
      if (o_slot_ready) begin
        s0_valid_r <= i_slot_valid;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (o_slice_start[e]) begin
          rd_bank_r[e] <= !rd_bank_r[e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Find the quad's column and the slice's first slot as the slot enters,
    // to keep them off the vertex address path.
    if (o_slot_ready && i_slot_valid) begin
      s0_slot_r <= i_slot;
      s0_quad_x_r <= i_slot.group ? i_slot.x : i_slot.x + COORD_W'({i_slot.quad, 1'b0});
      s0_slice_first_r <= !i_slot.be && i_slot.first && (i_slot.x == '0)
                          && (i_slot.y[CELL_LOG2-1:0] == '0);
    end
  end

  // stage 1 sees the RAM words, which hold while the pipeline stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= s0_move;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_slot_r   <= s0_out_slot;
      s1_mesh_r   <= use_mesh;
      s1_odd_i_r  <= cell_i[0];
      s1_odd_j_r  <= cell_j[0];
      s1_frac_x_r <= frac_x;
      s1_frac_y_r <= frac_y;
      for (int col = 0; col < 2; col++) begin
        s1_weight_left_r[col] <= 6'd32 - {1'b0, frac_x[col]};
        s1_weight_top_r[col]  <= 6'd32 - {1'b0, frac_y[col]};
      end
    end
  end

  // Keep each blend in carry-save form until the next stage, because the
  // vertex RAM output leaves too little of the cycle for a carry chain.
  always_comb begin
    for (int dj = 0; dj < 2; dj++) begin
      for (int col = 0; col < 2; col++) begin
        for (int c = 0; c < VERTEX_COORDS; c++) begin
          logic [BLEND_W-1:0] left;
          logic [BLEND_W-1:0] right;
          left  = BLEND_W'($signed(i_vb_rdata[{dj[0]^s1_odd_j_r, s1_odd_i_r}][c]));
          right = BLEND_W'($signed(i_vb_rdata[{dj[0]^s1_odd_j_r, !s1_odd_i_r}][c]));
          for (int k = 0; k < BLEND_WEIGHT_W; k++) begin
            row_rows[dj][col][c][k] = s1_weight_left_r[col][k] ? left << k : '0;
          end
          for (int k = 0; k < FRAC_W; k++) begin
            row_rows[dj][col][c][BLEND_WEIGHT_W+k] = s1_frac_x_r[col][k] ? right << k : '0;
          end
        end
      end
    end
  end

  // blend each cell row at both pixel columns
  for (genvar dj = 0; dj < 2; dj++) begin : g_row
    for (genvar col = 0; col < 2; col++) begin : g_col
      for (genvar c = 0; c < VERTEX_COORDS; c++) begin : g_coord
        slr_mesh_csa #(
            .ROWS (BLEND_ROWS),
            .WIDTH(BLEND_W)
        ) u_csa (
            .i_rows (row_rows[dj][col][c]),
            .o_sum  (row_sum[dj][col][c]),
            .o_carry(row_carry[dj][col][c])
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_slot_r <= s1_slot_r;
      s2_mesh_r <= s1_mesh_r;
      s2_weight_top_r <= s1_weight_top_r;
      s2_frac_y_r <= s1_frac_y_r;
      s2_sum_r <= row_sum;
      s2_carry_r <= row_carry;
    end
  end

  // add up each row blend and form the products along y
  always_comb begin
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < VERTEX_COORDS; c++) begin
        logic [BLEND_W-1:0] top_blend;
        logic [BLEND_W-1:0] bottom_blend;
        logic [  SUM_W-1:0] top;
        logic [  SUM_W-1:0] bottom;
        top_blend = s2_sum_r[0][p%2][c] + s2_carry_r[0][p%2][c];
        bottom_blend = s2_sum_r[1][p%2][c] + s2_carry_r[1][p%2][c];
        top = SUM_W'($signed(top_blend));
        bottom = SUM_W'($signed(bottom_blend));
        for (int k = 0; k < BLEND_WEIGHT_W; k++) begin
          pix_rows[p][c][k] = s2_weight_top_r[p/2][k] ? top << k : '0;
        end
        for (int k = 0; k < FRAC_W; k++) begin
          pix_rows[p][c][BLEND_WEIGHT_W+k] = s2_frac_y_r[p/2][k] ? bottom << k : '0;
        end
      end
    end
  end

  // blend the two cell rows at each pixel
  for (genvar p = 0; p < NUM_PIX; p++) begin : g_pix
    for (genvar c = 0; c < VERTEX_COORDS; c++) begin : g_coord
      slr_mesh_csa #(
          .ROWS (BLEND_ROWS),
          .WIDTH(SUM_W)
      ) u_csa (
          .i_rows (pix_rows[p][c]),
          .o_sum  (pix_sum[p][c]),
          .o_carry(pix_carry[p][c])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s3_slot_r  <= s2_slot_r;
      s3_mesh_r  <= s2_mesh_r;
      s3_sum_r   <= pix_sum;
      s3_carry_r <= pix_carry;
    end
  end

  // add up each pixel blend
  always_ff @(posedge i_clk) begin
    if (advance) begin
      s4_slot_r <= s3_slot_r;
      s4_mesh_r <= s3_mesh_r;
      for (int p = 0; p < NUM_PIX; p++) begin
        for (int c = 0; c < VERTEX_COORDS; c++) begin
          // only the bits above the mesh shift are kept
          /* verilator lint_off UNUSEDSIGNAL */
          logic [SUM_W-1:0] total;
          /* verilator lint_on UNUSEDSIGNAL */
          total = s3_sum_r[p][c] + s3_carry_r[p][c];
          s4_sum_r[p][c] <= total[SUM_W-1:MESH_SHIFT];
        end
      end
    end
  end

  // scale to 12 fraction bits and saturate, or take the pixel centre
  always_comb begin
    logic [            1:0]              out_scale;
    logic [GROUP_QUADS-1:0][COORD_W-1:0] group_x;
    logic [    COORD_W-1:0]              slot_quad_x;
    out_nxt.slot = s4_slot_r;
    out_scale = s4_slot_r.be ? s4_slot_r.scale : 2'd0;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      group_x[q] = s4_slot_r.x + COORD_W'(2 * q);
    end
    slot_quad_x = s4_slot_r.x + COORD_W'({s4_slot_r.quad, 1'b0});

    // place sample i at pixel i of a group, or at pixel i / 3 of a quad
    for (int i = 0; i < NUM_SAMPLES; i++) begin
      logic [COORD_W-1:0] column;
      logic [COORD_W-1:0] row;
      logic [POINT_W-1:0] point_x;
      logic [POINT_W-1:0] point_y;
      int                 pixel;
      if (s4_slot_r.group) begin
        pixel  = i % NUM_PIX;
        column = group_x[i/NUM_PIX] | COORD_W'(pixel % 2);
      end else begin
        pixel  = i / NUM_CHAN;
        column = slot_quad_x | COORD_W'(pixel % 2);
      end
      row = s4_slot_r.y | COORD_W'(pixel / 2);
      point_x = POINT_W'({column, 1'b1}) << out_scale;
      point_y = POINT_W'({row, 1'b1}) << out_scale;
      if (s4_mesh_r) begin
        out_nxt.pos[i].x = sat_pos(s4_sum_r[i/NUM_CHAN][2*(i%NUM_CHAN)]);
        out_nxt.pos[i].y = sat_pos(s4_sum_r[i/NUM_CHAN][2*(i%NUM_CHAN)+1]);
      end else begin
        out_nxt.pos[i].x = $signed(POS_W'({point_x, POS_SHIFT'(0)}));
        out_nxt.pos[i].y = $signed(POS_W'({point_y, POS_SHIFT'(0)}));
      end
    end
  end

  function automatic logic signed [POS_W-1:0] sat_pos(input logic signed [SCALED_W-1:0] scaled);
    if (scaled > POS_MAX) begin
      return POS_MAX[POS_W-1:0];
    end else if (scaled < POS_MIN) begin
      return POS_MIN[POS_W-1:0];
    end
    return scaled[POS_W-1:0];
  endfunction

  // register the output behind a skid buffer
  slr_skid #(
      .WIDTH($bits(mesh_out_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_valid_r),
      .o_ready(skid_ready),
      .i_data (out_nxt),
      .o_valid(skid_valid),
      .i_ready(i_out_ready),
      .o_data (o_out)
  );

  assign o_out_valid = skid_valid && i_rst_n;

`ifndef SYNTHESIS
  a_one_pixel_cell_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid_r |-> (frac_x[1] >= frac_x[0]));
  a_one_pixel_cell_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid_r |-> (frac_y[1] >= frac_y[0]));
  a_be_tile_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s0_valid_r && s0_slot_r.be) |-> $onehot(
      tile_hit
  ));
`endif

endmodule
