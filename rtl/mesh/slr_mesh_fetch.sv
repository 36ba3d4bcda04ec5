// Mesh vertex fetch

module slr_mesh_fetch
  import slr_pkg::*;
  import slr_mesh_pkg::*;
(
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    // only the panel size is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                                                            i_glb,
    input  bind_set_t                                                           i_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  owner_t    [NUM_SLOTS_BIND-1:0]                                      i_slot_owner,
    input  logic      [       NUM_CTX-1:0]                                      i_ctx_halted,
    input  logic      [       NUM_CTX-1:0]                                      i_ctx_drain,
    input  logic                                                                i_pf_valid,
    output logic                                                                o_pf_ready,
    input  pf_req_t                                                             i_pf,
    output logic      [      NUM_EYES-1:0]                                      o_pf_done,
    input  logic      [      NUM_EYES-1:0]                                      i_slice_start,
    input  logic                                                                i_vtx_valid,
    output logic                                                                o_vtx_ready,
    input  vtx_req_t                                                            i_vtx,
    output logic                                                                o_vtx_done,
    output logic      [   VTX_ENTRY_W-1:0]                                      o_vtx_done_entry,
    output logic      [ NUM_VTX_TILES-1:0]                                      o_vtx_live,
    output vtx_tile_t [ NUM_VTX_TILES-1:0]                                      o_vtx_tile,
    output logic                                                                o_rd_req_valid,
    input  logic                                                                i_rd_req_ready,
    output rd_req_t                                                             o_rd_req,
    input  logic                                                                i_rd_rsp_valid,
    output logic                                                                o_rd_rsp_ready,
    // the upper beat bits hold the reserved bytes and the tag only its index
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t                                                             i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [   NUM_VB_RAMS-1:0]                                      o_vb_we,
    output logic      [     VB_ADDR_W-1:0]                                      o_vb_addr,
    output vertex_t                                                             o_vb_data,
    output logic      [      NUM_EYES-1:0][           1:0][NUM_LAYERS-1:0]      o_rt_poison,
    output logic      [      NUM_EYES-1:0][           1:0][NUM_LAYERS-1:0][1:0] o_rt_rows,
    output logic      [ NUM_VTX_TILES-1:0][NUM_LAYERS-1:0]                      o_be_poison
);

  // prefetch intake
  logic         [       NUM_EYES-1:0]                                          pf_take;
  logic         [       NUM_EYES-1:0]                                          pf_pend_r;
  logic         [       NUM_EYES-1:0][               7:0]                      pf_slice_r;
  logic         [       NUM_EYES-1:0]                                          pf_bind_r;
  logic         [       NUM_EYES-1:0]                                          pf_vbank_r;
  logic         [       NUM_EYES-1:0]                                          wr_bank_r;
  logic         [       NUM_EYES-1:0][       AHEAD_W-1:0]                      ahead_r;
  logic         [       NUM_EYES-1:0]                                          pf_any_mesh;
  logic         [       NUM_EYES-1:0]                                          pf_skip;
  logic         [       NUM_EYES-1:0]                                          pf_can_start;
  logic         [COORD_W-CELL_LOG2:0]                                          stride_r;

  // job selection
  logic                                                                        start;
  logic         [          JOB_W-1:0]                                          start_job;
  logic                                                                        start_eye;
  logic         [     SET_BANK_W-1:0]                                          start_bind;
  logic         [     NUM_LAYERS-1:0]                                          start_mesh;
  logic         [     NUM_LAYERS-1:0]                                          start_fetch;
  logic         [     NUM_LAYERS-1:0][         CTX_W-1:0]                      start_ctx;
  logic         [     NUM_LAYERS-1:0][         CTX_W-1:0]                      start_owner;
  logic         [     NUM_LAYERS-1:0]                                          start_share;
  logic         [     NUM_LAYERS-1:0][               1:0]                      start_rows;

  // rows kept for the next slice of each eye
  logic         [       NUM_EYES-1:0][    NUM_LAYERS-1:0]                      kept_r;
  logic         [       NUM_EYES-1:0][               7:0]                      kept_slice_r;
  logic         [       NUM_EYES-1:0]                                          kept_bind_r;
  logic         [       NUM_EYES-1:0][    NUM_LAYERS-1:0][           1:0]      row_bank_r;
  logic         [       NUM_EYES-1:0][               1:0][NUM_LAYERS-1:0][1:0] rt_rows_r;
  logic         [       NUM_EYES-1:0][    NUM_LAYERS-1:0]                      owner_stop;

  // one job each for the display slices of both eyes and the writeback tile
  logic         [       NUM_JOBS-1:0]                                          job_eye_r;
  logic         [       NUM_JOBS-1:0][    SET_BANK_W-1:0]                      job_bind_r;
  logic         [       NUM_JOBS-1:0]                                          job_vbank_r;
  logic         [       NUM_JOBS-1:0][    NUM_LAYERS-1:0]                      job_fetch_r;
  logic         [       NUM_JOBS-1:0][    NUM_LAYERS-1:0]                      job_share_r;
  logic         [       NUM_JOBS-1:0][    NUM_LAYERS-1:0][     CTX_W-1:0]      job_ctx_r;
  logic         [     NUM_LAYERS-1:0][         CTX_W-1:0]                      tile_owner_r;
  logic         [       NUM_JOBS-1:0][    NUM_LAYERS-1:0][           1:0]      job_rows_r;
  logic         [       NUM_JOBS-1:0][      VINDEX_W-1:0]                      col0_r;
  logic         [       NUM_JOBS-1:0][      VINDEX_W-1:0]                      col_last_r;
  logic         [       NUM_JOBS-1:0][      VINDEX_W-1:0]                      row0_r;
  logic         [       NUM_JOBS-1:0][      VINDEX_W-1:0]                      row_last_r;
  logic         [       NUM_JOBS-1:0]                                          job_idle;

  // one walker per layer of each job
  fetch_state_e [    NUM_WALKERS-1:0]                                          state_r;
  logic         [    NUM_WALKERS-1:0][      VINDEX_W-1:0]                      row_r;
  logic         [    NUM_WALKERS-1:0][      VINDEX_W-1:0]                      col_r;
  logic         [    NUM_WALKERS-1:0][      VINDEX_W-1:0]                      left_r;
  logic         [    NUM_WALKERS-1:0][              19:0]                      vertex_index_r;
  logic         [    NUM_WALKERS-1:0][        ADDR_W-1:0]                      base_r;
  logic         [    NUM_WALKERS-1:0][        ADDR_W-1:0]                      addr_r;
  logic         [    NUM_WALKERS-1:0][      VINDEX_W-1:0]                      beats;
  logic         [    NUM_WALKERS-1:0]                                          row_end;
  logic         [    NUM_WALKERS-1:0]                                          walk_end;
  logic         [    NUM_WALKERS-1:0][         CTX_W-1:0]                      walk_ctx;
  logic         [    NUM_WALKERS-1:0]                                          walk_stop;
  logic         [        NUM_CTX-1:0]                                          ctx_stop;

  // burst issue
  logic         [    NUM_WALKERS-1:0]                                          eligible;
  logic         [       WALKER_W-1:0]                                          turn_r;
  logic                                                                        grant_any;
  logic         [       WALKER_W-1:0]                                          grant;
  logic         [          JOB_W-1:0]                                          grant_job;
  logic         [        LAYER_W-1:0]                                          grant_layer;
  logic                                                                        req_valid_r;
  rd_req_t                                                                     req_r;
  logic         [      NUM_READS-1:0]                                          free_r;
  logic                                                                        free_any;
  logic         [     READ_IDX_W-1:0]                                          free_idx;
  read_entry_t  [      NUM_READS-1:0]                                          table_r;
  read_entry_t                                                                 entry_nxt;
  logic                                                                        load;
  logic         [        NUM_CTX-1:0][CTX_READ_CNT_W-1:0]                      ctx_cnt_r;

  // job completion
  logic         [       NUM_JOBS-1:0]                                          active_r;
  logic         [       NUM_JOBS-1:0][    READ_CNT_W-1:0]                      cnt_r;
  logic         [       NUM_JOBS-1:0]                                          done_r;
  logic         [       NUM_JOBS-1:0]                                          finish;

  // beat path
  logic                                                                        beat_valid_r;
  logic         [     READ_IDX_W-1:0]                                          beat_tag_r;
  vertex_t                                                                     beat_data_r;
  logic                                                                        beat_err_r;
  logic                                                                        beat_last_r;
  logic         [         BEAT_W-1:0]                                          beat_index_r;
  logic         [         BEAT_W-1:0]                                          beat_cnt_r;
  read_entry_t                                                                 beat_entry;
  logic                                                                        beat_done;
  logic         [       VINDEX_W-1:0]                                          beat_column;
  logic         [    NUM_VB_RAMS-1:0]                                          we_r;
  logic         [      VB_ADDR_W-1:0]                                          waddr_r;
  vertex_t                                                                     wdata_r;
  logic         [       NUM_EYES-1:0][               1:0][NUM_LAYERS-1:0]      rt_poison_r;
  logic         [  NUM_VTX_TILES-1:0][    NUM_LAYERS-1:0]                      be_poison_r;
  logic         [  NUM_VTX_TILES-1:0]                                          vtx_live_r;
  vtx_tile_t    [  NUM_VTX_TILES-1:0]                                          vtx_tile_r;

  // Register the row stride, so no vertex address starts at the panel size
  // input.
  always_ff @(posedge i_clk) begin
    stride_r <= {1'b0, i_glb.width[COORD_W-1:CELL_LOG2]} + 1'b1;
  end

  // take one prefetch per eye at a time
  assign o_pf_ready = i_rst_n && !pf_pend_r[i_pf.eye];

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pf_take[e] = i_pf_valid && o_pf_ready && (i_pf.eye == e[0]);
      pf_any_mesh[e] = 1'b0;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (i_slot_owner[NUM_LAYERS*e+l].valid && i_bind[e][pf_bind_r[e]][l].enable
            && i_bind[e][pf_bind_r[e]][l].mesh_mode) begin
          pf_any_mesh[e] = 1'b1;
        end
      end

      // A slice without mesh layers is answered at once. A slice with one
      // waits until the slice that last used its bank has left the read stage.
      pf_skip[e] = pf_pend_r[e] && !pf_any_mesh[e];
      pf_can_start[e] = pf_pend_r[e] && pf_any_mesh[e] && (ahead_r[e] <= AHEAD_W'(1));
    end
  end

  // pick a job to start, a display slice ahead of a writeback tile
  always_comb begin
    start = 1'b0;
    start_job = JOB_BE;
    start_eye = i_vtx.tile.eye;
    start_bind = i_vtx.tile.bind_bank;
    if ((pf_can_start & ~active_r[NUM_EYES-1:0]) != '0) begin
      start = 1'b1;
      start_eye = !(pf_can_start[0] && !active_r[0]);
      start_job = JOB_W'(start_eye);
      start_bind = SET_BANK_W'(pf_bind_r[start_eye]);
    end else if (i_vtx_valid && !active_r[JOB_BE] && !done_r[JOB_BE]) begin
      start = 1'b1;
    end
    start = start && i_rst_n;

    for (int l = 0; l < NUM_LAYERS; l++) begin
      owner_t owner;
      owner = i_slot_owner[NUM_LAYERS*int'(start_eye)+l];
      start_owner[l] = owner.ctx;
      start_ctx[l] = (start_job == JOB_BE) ? i_vtx.tile.ctx : owner.ctx;
      start_mesh[l] = owner.valid && i_bind[start_eye][start_bind][l].enable
                      && i_bind[start_eye][start_bind][l].mesh_mode
                      && !((start_job == JOB_BE) && i_vtx.cleared[l]);

      // A writeback tile reads in its job's context but skips a stopped owner's layers.
      start_fetch[l] = start_mesh[l] && !ctx_stop[start_ctx[l]] && !ctx_stop[owner.ctx];
    end
  end

  // Keep row s + 1 of slice s for slice s + 1 of the same frame and bindings.
  // A new row takes the other bank of its parity, so the rows of the slice
  // still being sampled are never overwritten.
  always_comb begin
    logic [7:0] slice;
    logic       follows;
    slice = pf_slice_r[start_eye];
    follows = (slice != '0) && (slice == kept_slice_r[start_eye] + 8'd1)
              && (pf_bind_r[start_eye] == kept_bind_r[start_eye]);
    start_share = follows ? (kept_r[start_eye] & start_fetch) : '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      start_rows[l] = ~row_bank_r[start_eye][l];
      if (start_share[l]) begin
        start_rows[l][slice[0]] = row_bank_r[start_eye][l][slice[0]];
      end
    end
  end

  // contexts that stop reading, and owners that lose their kept rows
  assign ctx_stop = i_ctx_halted | i_ctx_drain;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        owner_t owner;
        owner = i_slot_owner[NUM_LAYERS*e+l];
        owner_stop[e][l] = !owner.valid || ctx_stop[owner.ctx];
      end
    end
  end

  // burst length: vertices left in the row, the 4 KB page and the burst limit
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      int                  j;
      int                  l;
      logic [VINDEX_W-1:0] page_left;
      j = w / NUM_LAYERS;
      l = w % NUM_LAYERS;
      page_left = VINDEX_W'(PAGE_BEATS) - VINDEX_W'(addr_r[w][11:VERTEX_BYTES_LOG2]);
      beats[w] = left_r[w];
      if (page_left < beats[w]) begin
        beats[w] = page_left;
      end
      if (VINDEX_W'(MAX_BURST) < beats[w]) begin
        beats[w] = VINDEX_W'(MAX_BURST);
      end
      row_end[w] = (left_r[w] == beats[w]);
      walk_end[w] = row_end[w] && (row_r[w] == row_last_r[j]);
      walk_ctx[w] = job_ctx_r[j][l];
      walk_stop[w] = ctx_stop[walk_ctx[w]] || ((j == int'(JOB_BE)) && ctx_stop[tile_owner_r[l]]);
      eligible[w] = (state_r[w] == FETCH_BURST) && !walk_stop[w]
                    && (ctx_cnt_r[walk_ctx[w]] < CTX_READ_CNT_W'(CTX_READS));

      // A writeback tile leaves one read of its context to display slices.
      if (j == int'(JOB_BE)) begin
        eligible[w] = eligible[w] && (ctx_cnt_r[walk_ctx[w]] < CTX_READ_CNT_W'(CTX_READS - 1));
      end
    end
  end

  // lowest free read entry
  always_comb begin
    free_any = (free_r != '0);
    free_idx = '0;
    for (int k = NUM_READS - 1; k >= 0; k--) begin
      if (free_r[k]) begin
        free_idx = READ_IDX_W'(k);
      end
    end
  end

  // Take walkers in turn, so a context held at its read share never stops
  // the layers of other contexts, in the same job or another.
  always_comb begin
    grant_any = 1'b0;
    grant = turn_r;
    for (int n = NUM_WALKERS - 1; n >= 0; n--) begin
      int w;
      w = int'(turn_r) + n;
      if (w >= NUM_WALKERS) begin
        w = w - NUM_WALKERS;
      end
      if (eligible[w]) begin
        grant_any = 1'b1;
        grant = WALKER_W'(w);
      end
    end
  end

  assign grant_job = grant[WALKER_W-1:LAYER_W];
  assign grant_layer = grant[LAYER_W-1:0];

  assign load = grant_any && (!req_valid_r || i_rd_req_ready) && free_any;

  always_comb begin
    logic [2:0] half_row;
    half_row = 3'(row_r[grant][VINDEX_W-1:1] - row0_r[grant_job][VINDEX_W-1:1]);
    entry_nxt.job = grant_job;
    entry_nxt.vbank = job_vbank_r[grant_job];
    entry_nxt.layer = grant_layer;
    entry_nxt.ctx = walk_ctx[grant];
    entry_nxt.row_parity = row_r[grant][0];
    entry_nxt.column = col_r[grant];
    if (grant_job == JOB_BE) begin
      entry_nxt.base = be_row(job_vbank_r[grant_job], grant_layer, half_row);
      entry_nxt.first_half = col0_r[grant_job][VINDEX_W-1:1];
    end else begin
      entry_nxt.base = rt_region(job_eye_r[grant_job],
                                 job_rows_r[grant_job][grant_layer][row_r[grant][0]], grant_layer);
      entry_nxt.first_half = '0;
    end
  end

  // issue the granted burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      turn_r <= '0;
    end else begin
      if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
      if (load) begin
        req_valid_r <= 1'b1;
        turn_r <= (grant == WALKER_W'(NUM_WALKERS - 1)) ? '0 : grant + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_r.addr <= addr_r[grant];
      req_r.len  <= 4'(beats[grant] - 1'b1);
      req_r.ctx  <= walk_ctx[grant];
      req_r.rt   <= (grant_job != JOB_BE);
      req_r.tag  <= 8'(free_idx);
    end
  end

  // walk the rows and bursts of each layer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_WALKERS{FETCH_IDLE}};
    end else begin
      for (int w = 0; w < NUM_WALKERS; w++) begin
        int j;
        int l;
        j = w / NUM_LAYERS;
        l = w % NUM_LAYERS;
        case (state_r[w])
          FETCH_IDLE: begin
            if (start && (start_job == JOB_W'(j)) && start_fetch[l]) begin
              state_r[w] <= FETCH_LAYER;
            end
          end
          FETCH_LAYER: begin
            row_r[w]   <= job_share_r[j][l] ? row_last_r[j] : row0_r[j];
            state_r[w] <= FETCH_ROW;
          end
          FETCH_ROW: begin
            vertex_index_r[w] <= 20'(row_r[w]) * 20'(stride_r) + 20'(col0_r[j]);
            base_r[w] <= i_bind[job_eye_r[j]][job_bind_r[j]][l].mesh_base;
            state_r[w] <= FETCH_ADDR;
          end
          FETCH_ADDR: begin
            addr_r[w]  <= base_r[w] + (ADDR_W'(vertex_index_r[w]) << VERTEX_BYTES_LOG2);
            col_r[w]   <= col0_r[j];
            left_r[w]  <= col_last_r[j] - col0_r[j] + 1'b1;
            state_r[w] <= FETCH_BURST;
          end
          FETCH_BURST: begin
            // drop the rest of a layer whose owner stops
            if (walk_stop[w]) begin
              state_r[w] <= FETCH_IDLE;
            end else if (load && (grant == WALKER_W'(w))) begin
              addr_r[w] <= addr_r[w] + (ADDR_W'(beats[w]) << VERTEX_BYTES_LOG2);
              col_r[w]  <= col_r[w] + beats[w];
              left_r[w] <= left_r[w] - beats[w];
              if (walk_end[w]) begin
                state_r[w] <= FETCH_IDLE;
              end else if (row_end[w]) begin
                row_r[w]   <= row_r[w] + 1'b1;
                state_r[w] <= FETCH_ROW;
              end
            end
          end
          default: state_r[w] <= FETCH_IDLE;
        endcase
      end
    end
  end

  // latch a job at its start
  always_ff @(posedge i_clk) begin
    if (start) begin
      job_eye_r[start_job]   <= start_eye;
      job_bind_r[start_job]  <= start_bind;
      job_fetch_r[start_job] <= start_fetch;
      job_ctx_r[start_job]   <= start_ctx;
      if (start_job == JOB_BE) begin
        logic [VINDEX_W-1:0] col0;
        logic [VINDEX_W-1:0] row0;
        logic [VINDEX_W-1:0] span;
        tile_owner_r <= start_owner;
        col0 = VINDEX_W'(i_vtx.tile.tile_x) << i_vtx.tile.scale;
        row0 = VINDEX_W'(i_vtx.tile.tile_y) << i_vtx.tile.scale;
        span = VINDEX_W'(1) << i_vtx.tile.scale;
        job_vbank_r[JOB_BE] <= i_vtx.entry;
        job_share_r[JOB_BE] <= '0;
        job_rows_r[JOB_BE] <= '0;
        col0_r[JOB_BE] <= col0;
        row0_r[JOB_BE] <= row0;
        col_last_r[JOB_BE] <= (col0 + span > VINDEX_W'(i_glb.width >> CELL_LOG2))
                              ? VINDEX_W'(i_glb.width >> CELL_LOG2) : col0 + span;
        row_last_r[JOB_BE] <= (row0 + span > VINDEX_W'(i_glb.height >> CELL_LOG2))
                              ? VINDEX_W'(i_glb.height >> CELL_LOG2) : row0 + span;
      end else begin
        job_vbank_r[start_job] <= pf_vbank_r[start_eye];
        job_share_r[start_job] <= start_share;
        job_rows_r[start_job] <= start_rows;
        col0_r[start_job] <= '0;
        row0_r[start_job] <= VINDEX_W'(pf_slice_r[start_eye]);
        col_last_r[start_job] <= VINDEX_W'(i_glb.width >> CELL_LOG2);
        row_last_r[start_job] <= VINDEX_W'(pf_slice_r[start_eye]) + 1'b1;
      end
    end
  end

  // record where each read's beats go
  always_ff @(posedge i_clk) begin
    if (load) begin
      table_r[free_idx] <= entry_nxt;
    end
  end

  // finish a job once its layers are issued and their reads have all returned
  always_comb begin
    for (int k = 0; k < NUM_JOBS; k++) begin
      job_idle[k] = 1'b1;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (state_r[NUM_LAYERS*k+l] != FETCH_IDLE) begin
          job_idle[k] = 1'b0;
        end
      end
      finish[k] = active_r[k] && job_idle[k] && (cnt_r[k] == '0);
    end
  end

  assign beat_done = beat_valid_r && beat_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_pend_r <= '0;
      wr_bank_r <= '0;
      ahead_r <= '0;
      active_r <= '0;
      cnt_r <= '0;
      ctx_cnt_r <= '0;
      done_r <= '0;
      free_r <= '1;
      rt_poison_r <= '0;
      be_poison_r <= '0;
      vtx_live_r <= '0;
      vtx_tile_r <= '0;
      kept_r <= '0;
      kept_slice_r <= '0;
      kept_bind_r <= '0;
      row_bank_r <= '0;
      rt_rows_r <= '0;
    end else begin
      done_r <= '0;

      // prefetch requests and the slices that start reading
      for (int e = 0; e < NUM_EYES; e++) begin
        ahead_r[e] <= ahead_r[e] + AHEAD_W'(pf_take[e]) - AHEAD_W'(i_slice_start[e]);
        if (pf_take[e]) begin
          pf_pend_r[e]  <= 1'b1;
          pf_slice_r[e] <= i_pf.slice;
          pf_bind_r[e]  <= i_pf.bank;
          pf_vbank_r[e] <= wr_bank_r[e];
          wr_bank_r[e]  <= !wr_bank_r[e];
        end
        if (pf_skip[e]) begin
          pf_pend_r[e] <= 1'b0;
          done_r[e] <= 1'b1;
          kept_r[e] <= '0;
        end
      end

      // start a job and mark the layers it will not read
      if (start) begin
        active_r[start_job] <= 1'b1;
        if (start_job == JOB_BE) begin
          be_poison_r[i_vtx.entry] <= start_mesh & ~start_fetch;
          vtx_live_r[i_vtx.entry]  <= 1'b1;
          vtx_tile_r[i_vtx.entry]  <= i_vtx.tile;
        end else begin
          pf_pend_r[start_eye] <= 1'b0;
          rt_poison_r[start_eye][pf_vbank_r[start_eye]] <= start_mesh & ~start_fetch;
          rt_rows_r[start_eye][pf_vbank_r[start_eye]] <= start_rows;
          row_bank_r[start_eye] <= start_rows;
          kept_r[start_eye] <= start_fetch;
          kept_slice_r[start_eye] <= pf_slice_r[start_eye];
          kept_bind_r[start_eye] <= pf_bind_r[start_eye];
        end
      end
      for (int k = 0; k < NUM_JOBS; k++) begin
        if (finish[k]) begin
          active_r[k] <= 1'b0;
          done_r[k]   <= 1'b1;
        end
      end

      // reads in flight per job and per context
      for (int k = 0; k < NUM_JOBS; k++) begin
        cnt_r[k] <= cnt_r[k] + READ_CNT_W'(load && (grant_job == JOB_W'(k)))
                    - READ_CNT_W'(beat_done && (beat_entry.job == JOB_W'(k)));
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_cnt_r[c] <= ctx_cnt_r[c] + CTX_READ_CNT_W'(load && (walk_ctx[grant] == CTX_W'(c)))
                        - CTX_READ_CNT_W'(beat_done && (beat_entry.ctx == CTX_W'(c)));
      end
      if (load) begin
        free_r[free_idx] <= 1'b0;
      end
      if (beat_done) begin
        free_r[beat_tag_r] <= 1'b1;
      end

      // a failed beat spoils its rows for the slice or tile
      if (beat_valid_r && beat_err_r) begin
        if (beat_entry.job == JOB_BE) begin
          be_poison_r[beat_entry.vbank][beat_entry.layer] <= 1'b1;
        end else begin
          rt_poison_r[beat_entry.job[0]][beat_entry.vbank][beat_entry.layer] <= 1'b1;
          kept_r[beat_entry.job[0]][beat_entry.layer] <= 1'b0;
        end
      end

      // A halt or reset while a job reads spoils that owner's layers of the job.
      for (int j = 0; j < NUM_JOBS; j++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (active_r[j] && job_fetch_r[j][l] && (ctx_stop[job_ctx_r[j][l]]
              || ((j == NUM_EYES) && ctx_stop[tile_owner_r[l]]))) begin
            if (j == NUM_EYES) begin
              be_poison_r[job_vbank_r[j]][l] <= 1'b1;
            end else begin
              rt_poison_r[1'(j)][job_vbank_r[j]][l] <= 1'b1;
            end
          end
        end
      end

      // A halt or reset of the owner drops its kept rows, because responses
      // still due to it may be lost and its bindings may change.
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (owner_stop[e][l]) begin
            kept_r[e][l] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req = req_r;
  assign o_pf_done = done_r[NUM_EYES-1:0];
  assign o_vtx_ready = start && (start_job == JOB_BE);
  assign o_vtx_done = done_r[JOB_BE];
  assign o_vtx_done_entry = job_vbank_r[JOB_BE];
  assign o_vtx_live = vtx_live_r;
  assign o_vtx_tile = vtx_tile_r;

  assign o_rt_poison = rt_poison_r;
  assign o_rt_rows = rt_rows_r;
  assign o_be_poison = be_poison_r;

  // register each beat, then place it by its read entry
  assign o_rd_rsp_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_cnt_r   <= '0;
    end else begin
      beat_valid_r <= i_rd_rsp_valid;
      if (i_rd_rsp_valid) begin
        beat_cnt_r <= i_rd_rsp.last ? '0 : beat_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp_valid) begin
      beat_tag_r   <= i_rd_rsp.tag[READ_IDX_W-1:0];
      beat_data_r  <= i_rd_rsp.data[VERTEX_W-1:0];
      beat_err_r   <= i_rd_rsp.resp[1];
      beat_last_r  <= i_rd_rsp.last;
      beat_index_r <= beat_cnt_r;
    end
  end

  assign beat_entry  = table_r[beat_tag_r];
  assign beat_column = beat_entry.column + VINDEX_W'(beat_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r <= '0;
    end else begin
      we_r <= '0;
      if (beat_valid_r) begin
        we_r[{beat_entry.row_parity, beat_column[0]}] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      waddr_r <= beat_entry.base + VB_ADDR_W'(beat_column[VINDEX_W-1:1])
                 - VB_ADDR_W'(beat_entry.first_half);
      wdata_r <= beat_data_r;
    end
  end

  assign o_vb_we   = we_r & {NUM_VB_RAMS{i_rst_n}};
  assign o_vb_addr = waddr_r;
  assign o_vb_data = wdata_r;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
  a_req_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> ({1'b0, o_rd_req.addr[11:0]} + ((13'(o_rd_req.len) + 13'd1) << 5)
                        <= 13'd4096));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> !free_r[beat_tag_r]);
  a_pf_one_per_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_valid && o_pf_ready) |-> !active_r[JOB_W'(i_pf.eye)]);
  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((ahead_r[0] != '1) && (ahead_r[1] != '1)));
  a_slice_prefetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_slice_start[0] |-> (ahead_r[0] != '0)) and (i_slice_start[1] |-> (ahead_r[1] != '0)));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(cnt_r[0]) + int'(cnt_r[1]) + int'(cnt_r[2]) <= NUM_READS));
  a_ctx_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> (ctx_cnt_r[walk_ctx[grant]] < CTX_READ_CNT_W'(CTX_READS)));
  a_be_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load && (grant_job == JOB_BE)) |-> (ctx_cnt_r[walk_ctx[grant]] == '0));
  a_share_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && (start_job != JOB_BE) && (start_share != '0)) |-> (pf_slice_r[start_eye] != '0));
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (we_r != '0) |-> (int'(waddr_r) < VB_DEPTH));
`endif

endmodule
