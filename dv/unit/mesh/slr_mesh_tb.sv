// Mesh unit testbench

module slr_mesh_tb;
  import slr_pkg::*;

  localparam int WATCHDOG = 3000000;

  typedef enum int {
    PF_NEED,
    PF_SENT,
    PF_READY
  } pf_state_e;

  // one mesh in memory, or an area no read may touch
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int              ctx;
    int              eye;
    bit              forbidden;
  } region_t;

  // one read waiting for its data
  typedef struct {
    longint unsigned addr;
    int              beats;
    int              tag;
    longint          due;
    bit              err;
    int              ctx;
    bit              spoiled;
  } read_t;

  // a writeback job walked tile by tile
  typedef struct {
    int eye;
    int scale;
    int ctx;
    int tile;
    int group;
  } be_job_t;

  logic                           clk = 1'b0;
  logic                           rst_n;
  glb_cfg_t                       glb;
  bind_set_t                      bind_cfg;
  owner_t    [NUM_SLOTS_BIND-1:0] slot_owner;
  logic      [       NUM_CTX-1:0] ctx_halted;
  logic      [       NUM_CTX-1:0] ctx_drain;
  logic                           pf_valid;
  logic                           pf_ready;
  pf_req_t                        pf_req;
  logic      [      NUM_EYES-1:0] pf_done;
  logic                           in_valid;
  logic                           in_ready;
  slot_t                          in_slot;
  logic                           out_valid;
  logic                           out_ready;
  mesh_out_t                      out;
  logic                           vtx_valid;
  logic                           vtx_ready;
  vtx_req_t                       vtx_req;
  logic                           vtx_done;
  logic      [   VTX_ENTRY_W-1:0] vtx_done_entry;
  logic                           vtx_used;
  logic      [   VTX_ENTRY_W-1:0] vtx_used_entry;
  logic                           rd_req_valid;
  logic                           rd_req_ready;
  rd_req_t                        rd_req;
  logic                           rd_rsp_valid;
  logic                           rd_rsp_ready;
  rd_rsp_t                        rd_rsp;

  always #1 clk = ~clk;

  slr_mesh u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_glb         (glb),
      .i_bind        (bind_cfg),
      .i_slot_owner  (slot_owner),
      .i_ctx_halted  (ctx_halted),
      .i_ctx_drain   (ctx_drain),
      .i_pf_valid    (pf_valid),
      .o_pf_ready    (pf_ready),
      .i_pf          (pf_req),
      .o_pf_done     (pf_done),
      .i_vtx_valid   (vtx_valid),
      .o_vtx_ready   (vtx_ready),
      .i_vtx         (vtx_req),
      .o_vtx_done    (vtx_done),
      .o_vtx_done_entry(vtx_done_entry),
      .o_vtx_used    (vtx_used),
      .o_vtx_used_entry(vtx_used_entry),
      .i_slot_valid  (in_valid),
      .o_slot_ready  (in_ready),
      .i_slot        (in_slot),
      .o_out_valid   (out_valid),
      .i_out_ready   (out_ready),
      .o_out         (out),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req      (rd_req),
      .i_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp_ready(rd_rsp_ready),
      .i_rd_rsp      (rd_rsp)
  );

  // test setup
  string           test_name;
  int              width;
  int              height;
  bit              use_mesh_layers;
  bit              rebind;
  bit              use_be;
  bit              inject_err;
  bit              owner_clears;
  int              clears;
  int              cleared_checked;
  int              lat_min;
  int              lat_max;
  int              in_pct;
  int              out_pct;
  int              req_pct;
  int              rsp_pct;
  int              queue_max;
  int              frames_target;
  int              be_tiles_target;

  // memory and meshes
  int unsigned     mem          [longint unsigned];
  region_t         regions      [$];
  longint unsigned next_base;
  longint unsigned err_vertex;
  int              err_eye;
  int              err_layer;
  int              err_row;
  int              err_col;
  longint unsigned err_base;

  // walker state
  int              frame_bank   [NUM_EYES];
  int              commit_bank  [NUM_EYES];
  bit              bound        [NUM_EYES];
  int              row_y        [NUM_EYES];
  int              frames_done  [NUM_EYES];
  pf_state_e       pf_state     [NUM_EYES];
  int              pf_slice     [NUM_EYES];
  int              bank_slots   [NUM_EYES][2];
  int              tie_eye;
  be_job_t         be_jobs      [2];
  int              be_tiles_done;
  bit              entry_live   [NUM_VTX_TILES];
  bit              entry_ready  [NUM_VTX_TILES];
  vtx_tile_t       entry_tile   [NUM_VTX_TILES];
  bit              fetch_busy;
  int              fetch_entry;
  int              fetches;
  bit              clear_tiles;
  logic [NUM_LAYERS-1:0] cleared_layers;
  logic [NUM_LAYERS-1:0] entry_cleared[NUM_VTX_TILES];
  logic [NUM_LAYERS-1:0] be_skip_layers;
  int              cleared_fetches;
  int              cleared_reads_checked;
  int              be_slots_sent;
  int              used_pulses;
  bit              vtx_trace;
  slot_t           slot_q       [$];

  // counters and checks
  int              errors;
  longint          cyc;
  int              sent;
  int              received;
  int              mesh_checked;
  int              centre_checked;
  int              group_checked;
  int              be_mesh_checked;
  int              saturated;
  int              released_seen;
  int              released_expected;
  int              reads;
  int              read_errors;
  longint          rt_beats;
  int              eye_frame      [NUM_EYES];
  int              vertex_reads   [longint unsigned];
  int              reread_vertices;
  longint          mesh_layer_pixels;
  longint          output_pixels;
  int              slice_waits;
  int              eye_waits      [NUM_EYES];
  int              slow_ctx;
  int              slow_lat_min;
  int              slow_lat_max;
  int              pulse_ctx;
  int              pulse_layer;
  int              pulse_left;
  int              pulses;
  int              spoiled_reads;
  int              be_stopped_slots;
  bit              pulse_in_window[NUM_EYES];
  bit              slice_spoiled  [NUM_EYES][256];
  bit              slot_spoil_q   [$];
  bit              exp_spoil_q    [$];
  bit              in_spoil;
  int              released_allowed;
  bit              req_waiting;
  logic [NUM_CTX-1:0] halted_before;
  logic [NUM_CTX-1:0] drain_before;
  logic [NUM_CTX-1:0] halted_last;
  logic [NUM_CTX-1:0] halted_older;
  logic [NUM_CTX-1:0] drain_last;
  logic [NUM_CTX-1:0] drain_older;
  int              count_waits;
  int              be_pending     [NUM_CTX];
  slot_t           exp_q          [$];
  read_t           pending        [$];
  read_t           active;
  bit              active_valid;
  int              active_beat;

  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s", cyc, what);
      end
    end
  endtask

  // memory words, random where never written
  function automatic int unsigned read_word(longint unsigned addr);
    if (!mem.exists(addr >> 2)) begin
      mem[addr>>2] = $urandom();
    end
    return mem[addr>>2];
  endfunction

  function automatic longint unsigned mesh_bytes();
    return longint'(width / 16 + 1) * longint'(height / 16 + 1) * 32;
  endfunction

  // bursts of one vertex row, cut at 4 KB pages and at 16 beats
  function automatic int row_bursts(longint unsigned base, int row);
    longint unsigned addr;
    int              left;
    int              count;
    left  = width / 16 + 1;
    addr  = base + longint'(row) * longint'(left) * 32;
    count = 0;
    while (left > 0) begin
      int beats;
      beats = int'((4096 - addr % 4096) / 32);
      if (beats > left) begin
        beats = left;
      end
      if (beats > 16) begin
        beats = 16;
      end
      addr += 32 * longint'(beats);
      left -= beats;
      count++;
    end
    return count;
  endfunction

  // round trips of two reads that the busiest context needs for the rows of slice 0
  function automatic int slice0_round_trips();
    int bursts[NUM_CTX];
    int most;
    foreach (bursts[c]) begin
      bursts[c] = 0;
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        owner_t owner;
        bind_t  b;
        owner = slot_owner[NUM_LAYERS*e+l];
        b = bind_cfg[e][commit_bank[e]][l];
        if (owner.valid && b.enable && b.mesh_mode) begin
          bursts[owner.ctx] += row_bursts(b.mesh_base, 0) + row_bursts(b.mesh_base, 1);
        end
      end
    end
    most = 1;
    foreach (bursts[c]) begin
      if ((bursts[c] + 1) / 2 > most) begin
        most = (bursts[c] + 1) / 2;
      end
    end
    return most;
  endfunction

  // place a region at a random 64-byte offset inside a fresh 8 KB stretch
  function automatic longint unsigned new_region(int eye, int ctx, bit forbidden);
    region_t r;
    r.base = next_base + 64 * longint'($urandom_range(0, 63));
    r.size = mesh_bytes();
    r.ctx = ctx;
    r.eye = eye;
    r.forbidden = forbidden;
    regions.push_back(r);
    next_base = (r.base + r.size + 8191) & ~longint'(4095);
    return r.base;
  endfunction

  // Write a mesh near the identity with a per-channel shift. About one
  // value in twelve is pushed far outside the panel to reach saturation.
  task automatic write_mesh(longint unsigned base);
    for (int j = 0; j <= height / 16; j++) begin
      for (int i = 0; i <= width / 16; i++) begin
        longint unsigned vertex;
        vertex = base + (longint'(j) * (width / 16 + 1) + i) * 32;
        for (int k = 0; k < 8; k++) begin
          int value;
          if (k >= 6) begin
            value = int'($urandom());
          end else if ($urandom_range(0, 11) == 0) begin
            value = ($urandom_range(0, 1) == 0) ? int'($urandom_range(32'h4000_0000, 32'h7fff_ffff))
                                                : -int'($urandom_range(32'h4000_0000, 32'h7fff_ffff));
          end else begin
            value = (((k % 2 == 0) ? i : j) * 16 + $urandom_range(0, 6) - 3) * 65536
                    + int'($urandom_range(0, 65535)) + (k / 2 - 1) * 40000;
          end
          mem[(vertex+4*k)>>2] = int'(value);
        end
      end
    end
  endtask

  // bind one layer of one bank, with a forbidden base when no mesh is read
  task automatic bind_layer(int eye, int bank, int layer, bit enable, bit mesh_mode);
    bind_t b;
    int    ctx;
    ctx = int'(slot_owner[NUM_LAYERS*eye+layer].ctx);
    b = '0;
    b.enable = enable;
    b.mesh_mode = mesh_mode;
    b.fmt = ($urandom_range(0, 3) == 0) ? FMT_YUV420 : FMT_RGBA8;
    if (enable && mesh_mode && slot_owner[NUM_LAYERS*eye+layer].valid) begin
      b.mesh_base = ADDR_W'(new_region(eye, ctx, 1'b0));
      write_mesh(b.mesh_base);
    end else begin
      b.mesh_base = ADDR_W'(new_region(eye, ctx, 1'b1));
    end
    bind_cfg[eye][bank][layer] = b;
  endtask

  task automatic bind_bank_random(int eye, int bank);
    for (int l = 0; l < NUM_LAYERS; l++) begin
      bit enable;
      bit mesh_mode;
      enable = ($urandom_range(0, 4) != 0);
      mesh_mode = use_mesh_layers && ($urandom_range(0, 2) != 0);
      if (inject_err && (eye == err_eye) && (l == err_layer)) begin
        enable = 1'b1;
        mesh_mode = 1'b1;
      end
      if ((pulse_ctx >= 0) && (eye == 0) && (l == pulse_layer)) begin
        enable = 1'b1;
        mesh_mode = 1'b1;
      end
      if (slow_ctx >= 0) begin
        enable = (eye == 0) || (l == 0);
        mesh_mode = (eye == 0) ? (l < 3) : 1'b1;
      end
      if (!inject_err || (eye != err_eye) || (l != err_layer) || (err_base == 0)) begin
        bind_layer(eye, bank, l, enable, mesh_mode);
      end else begin
        bind_cfg[eye][bank][l] = bind_cfg[eye][1-bank][l];
      end
    end
  endtask

  // Expected position of sample i, from the interface rules. A group slot
  // gives every sample the centre of its own pixel, and a quad slot gives
  // sample 3p + c the position of channel c at pixel p of its quad.
  function automatic void expect_position(slot_t s, int i, output int px, output int py,
                                          output bit sat);
    int    scale;
    int    quad;
    int    pixel;
    int    c;
    int    tx;
    int    ty;
    bind_t b;
    if (s.group) begin
      quad = i / 4;
      pixel = i % 4;
      c = 0;
    end else begin
      quad = int'(s.quad);
      pixel = i / 3;
      c = i % 3;
    end
    scale = s.be ? int'(s.scale) : 0;
    tx = (2 * (int'(s.x) + 2 * quad + pixel % 2) + 1) << scale;
    ty = (2 * (int'(s.y) + pixel / 2) + 1) << scale;
    b = bind_cfg[s.eye][s.bind_bank][s.layer];
    sat = 1'b0;
    if (!mesh_sampled(s)) begin
      px = tx * 2048;
      py = ty * 2048;
    end else begin
      int     vi;
      int     vj;
      int     ax;
      int     ay;
      longint sum_x;
      longint sum_y;
      vi = tx / 32;
      vj = ty / 32;
      ax = tx % 32;
      ay = ty % 32;
      sum_x = 0;
      sum_y = 0;
      for (int corner = 0; corner < 4; corner++) begin
        int              di;
        int              dj;
        longint          weight;
        longint unsigned vertex;
        di = corner % 2;
        dj = corner / 2;
        weight = longint'(di ? ax : 32 - ax) * longint'(dj ? ay : 32 - ay);
        vertex = longint'(b.mesh_base) + (longint'(vj + dj) * (width / 16 + 1) + (vi + di)) * 32;
        sum_x += weight * longint'(int'(read_word(vertex + 8 * c)));
        sum_y += weight * longint'(int'(read_word(vertex + 8 * c + 4)));
      end
      px = clamp26(sum_x >>> 14, sat);
      py = clamp26(sum_y >>> 14, sat);
    end
  endfunction

  // a quad slot sampled at mesh positions
  function automatic bit mesh_sampled(slot_t s);
    return !s.group && !s.bg && !s.fill && bind_cfg[s.eye][s.bind_bank][s.layer].mesh_mode;
  endfunction

  function automatic int clamp26(longint value, inout bit sat);
    if (value > longint'(33554431)) begin
      sat = 1'b1;
      return 33554431;
    end else if (value < -longint'(33554432)) begin
      sat = 1'b1;
      return -33554432;
    end
    return int'(value);
  endfunction

  // quads of a slot that use the vertex that returns an error
  function automatic bit expect_released(slot_t s);
    if (!inject_err || !mesh_sampled(s)) begin
      return 1'b0;
    end
    if ((int'(s.eye) != err_eye) || (int'(s.layer) != err_layer)) begin
      return 1'b0;
    end
    if (!s.be) begin
      return (int'(s.y) / 16 == err_row) || (int'(s.y) / 16 == err_row - 1);
    end else begin
      int k;
      int i0;
      int j0;
      k = int'(s.scale);
      i0 = (int'(s.x) / 16) << k;
      j0 = (int'(s.y) / 16) << k;
      return (err_col >= i0) && (err_col <= i0 + (1 << k)) && (err_row >= j0)
             && (err_row <= j0 + (1 << k));
    end
  endfunction

  function automatic slot_t base_slot();
    slot_t s;
    s = '0;
    s.tag = TAG_W'($urandom());
    s.pose_bank = 1'($urandom_range(0, 1));
    return s;
  endfunction

  // Queue the slots of one group, bottom layer first. A layer in mesh mode
  // takes a quad slot for each live quad it covers, and any other layer one
  // group slot. A YUV layer takes each slot once per plane.
  task automatic push_group(slot_t group);
    slot_t slots[$];
    int    live_pixels;
    live_pixels = 0;
    for (int q = 0; q < GROUP_QUADS; q++) begin
      if (group.live_quads[q]) begin
        live_pixels |= 15 << (4 * q);
      end
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      bind_t b;
      b = bind_cfg[group.eye][group.bind_bank][l];
      if (b.enable && slot_owner[NUM_LAYERS*int'(group.eye)+l].valid
          && !(group.be && be_skip_layers[l])) begin
        slot_t s;
        bit    fill;
        s = group;
        s.layer = 2'(l);
        s.owner = slot_owner[NUM_LAYERS*int'(group.eye)+l].ctx;
        s.ctx = group.be ? group.ctx : s.owner;
        fill = ($urandom_range(0, 15) == 0) || ctx_halted[s.ctx] || ctx_drain[s.ctx]
               || ctx_halted[s.owner] || ctx_drain[s.owner];
        s.fill = fill;
        if (s.be && b.mesh_mode && (ctx_halted[s.owner] || ctx_drain[s.owner])) begin
          be_stopped_slots++;
        end
        if (b.mesh_mode) begin
          for (int q = 0; q < GROUP_QUADS; q++) begin
            if (group.live_quads[q] && ($urandom_range(0, 7) != 0)) begin
              s.group = 1'b0;
              s.quad = 2'(q);
              s.mask = GROUP_PIX'($urandom_range(1, 15)) << (4 * q);
              s.plane = 1'b0;
              slots.push_back(s);
              if (b.fmt == FMT_YUV420) begin
                s.plane = 1'b1;
                slots.push_back(s);
              end
            end
          end
        end else begin
          s.group = 1'b1;
          s.quad = '0;
          s.mask = GROUP_PIX'($urandom()) & GROUP_PIX'(live_pixels);
          if (s.mask == '0) begin
            s.mask = GROUP_PIX'(live_pixels);
          end
          s.plane = 1'b0;
          slots.push_back(s);
          if (b.fmt == FMT_YUV420) begin
            s.plane = 1'b1;
            slots.push_back(s);
          end
        end
      end
    end
    if (slots.size() == 0) begin
      slot_t s;
      s = group;
      s.bg = 1'b1;
      s.group = 1'b1;
      s.mask = GROUP_PIX'(live_pixels);
      slots.push_back(s);
    end
    foreach (slots[k]) begin
      slots[k].first = (k == 0);
      slots[k].last = (k == slots.size() - 1);
      slot_q.push_back(slots[k]);
      slot_spoil_q.push_back(!slots[k].be && slice_spoiled[slots[k].eye][slots[k].y/16]);
      bank_slots[slots[k].eye][slots[k].bind_bank]++;
    end
  endtask

  // a display row pair in groups of three quads, the last one cut by the edge
  task automatic push_row_pair(int eye);
    output_pixels += 2 * width;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      bind_t b;
      b = bind_cfg[eye][frame_bank[eye]][l];
      if (b.enable && b.mesh_mode && slot_owner[NUM_LAYERS*eye+l].valid) begin
        mesh_layer_pixels += 2 * width;
      end
    end
    for (int x = 0; x < width; x += GROUP_WIDTH) begin
      slot_t g;
      g = base_slot();
      g.eye = 1'(eye);
      g.x = COORD_W'(x);
      g.y = COORD_W'(row_y[eye]);
      g.bind_bank = 1'(frame_bank[eye]);
      for (int q = 0; q < GROUP_QUADS; q++) begin
        g.live_quads[q] = (x + 2 * q < width);
      end
      g.sof = (x == 0) && (row_y[eye] == 0);
      g.eol = (x + GROUP_WIDTH >= width);
      g.eof = g.eol && (row_y[eye] + 2 >= height);
      push_group(g);
    end
  endtask

  // tile tag of a writeback job's current tile
  function automatic vtx_tile_t job_tile(int index);
    vtx_tile_t t;
    int        tiles_x;
    tiles_x = ((width >> be_jobs[index].scale) + 15) / 16;
    t.eye = 1'(be_jobs[index].eye);
    t.bind_bank = 1'(commit_bank[be_jobs[index].eye]);
    t.ctx = CTX_W'(be_jobs[index].ctx);
    t.scale = 2'(be_jobs[index].scale);
    t.tile_x = TILE_INDEX_W'(be_jobs[index].tile % tiles_x);
    t.tile_y = TILE_INDEX_W'(be_jobs[index].tile / tiles_x);
    return t;
  endfunction

  // the tile of a writeback slot
  function automatic vtx_tile_t slot_tile(slot_t s);
    vtx_tile_t t;
    t.eye = s.eye;
    t.bind_bank = s.bind_bank;
    t.ctx = s.ctx;
    t.scale = s.scale;
    t.tile_x = s.x[COORD_W-1:4];
    t.tile_y = s.y[COORD_W-1:4];
    return t;
  endfunction

  // an entry is free once no slot of its tile waits or is inside
  function automatic bit entry_free(int k);
    if (!entry_live[k]) begin
      return 1'b1;
    end
    if (fetch_busy && (fetch_entry == k)) begin
      return 1'b0;
    end
    if (in_valid && in_slot.be && (slot_tile(in_slot) == entry_tile[k])) begin
      return 1'b0;
    end
    foreach (slot_q[n]) begin
      if (slot_q[n].be && (slot_tile(slot_q[n]) == entry_tile[k])) begin
        return 1'b0;
      end
    end
    foreach (exp_q[n]) begin
      if (exp_q[n].be && (slot_tile(exp_q[n]) == entry_tile[k])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Push a job's groups once its tile is fetched, or else ask for the tile
  // in an entry that no queued slot uses. An entry that held the same tile
  // is reused, so no two entries carry one tile.
  task automatic fetch_or_push(int index);
    vtx_tile_t t;
    int        pick;
    t = job_tile(index);
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      if (entry_live[k] && entry_ready[k] && (entry_tile[k] == t)) begin
        be_skip_layers = entry_cleared[k];
        push_be_groups(index);
        be_skip_layers = '0;
        return;
      end
    end
    if (fetch_busy || vtx_valid) begin
      return;
    end
    pick = -1;
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      if (entry_live[k] && (entry_tile[k] == t)) begin
        pick = k;
      end
    end
    if (pick < 0) begin
      for (int k = NUM_VTX_TILES - 1; k >= 0; k--) begin
        if (entry_free(k)) begin
          pick = k;
        end
      end
    end
    if ((pick < 0) || !entry_free(pick)) begin
      return;
    end
    entry_live[pick] = 1'b1;
    entry_ready[pick] = 1'b0;
    entry_tile[pick] = t;

    // clear some layers of the tile, as an owner change does to a capture
    cleared_layers = '0;
    if (clear_tiles) begin
      cleared_layers = NUM_LAYERS'($urandom_range(0, (1 << NUM_LAYERS) - 1));
      for (int l = 0; l < NUM_LAYERS; l++) begin
        bind_t b;
        b = bind_cfg[t.eye][t.bind_bank][l];
        if (cleared_layers[l] && b.enable && b.mesh_mode
            && slot_owner[NUM_LAYERS*int'(t.eye)+l].valid) begin
          cleared_fetches++;
        end
      end
    end
    entry_cleared[pick] = cleared_layers;
    fetch_busy = 1'b1;
    fetch_entry = pick;
    fetches++;
    vtx_valid <= 1'b1;
    vtx_req.entry <= VTX_ENTRY_W'(pick);
    vtx_req.tile <= t;
    vtx_req.cleared <= cleared_layers;
    if (vtx_trace) begin
      $display("cycle %0d: fetch tile (%0d,%0d) scale %0d eye %0d bank %0d ctx %0d into entry %0d",
               cyc, t.tile_x, t.tile_y, t.scale, t.eye, t.bind_bank, t.ctx, pick);
    end
  endtask

  // Some groups of a writeback job, never past the end of its tile. A tile
  // holds eight row pairs of three groups at tile x + 0, 6 and 12.
  task automatic push_be_groups(int index);
    int dst_w;
    int dst_h;
    int tiles_x;
    int tiles_y;
    int count;
    dst_w = width >> be_jobs[index].scale;
    dst_h = height >> be_jobs[index].scale;
    tiles_x = (dst_w + 15) / 16;
    tiles_y = (dst_h + 15) / 16;
    count = $urandom_range(1, 24);
    while (count > 0) begin
      int tile_x;
      int tile_y;
      int x;
      int y;
      tile_x = be_jobs[index].tile % tiles_x;
      tile_y = be_jobs[index].tile / tiles_x;
      x = tile_x * 16 + GROUP_WIDTH * (be_jobs[index].group % 3);
      y = tile_y * 16 + 2 * (be_jobs[index].group / 3);
      if ((x < dst_w) && (y < dst_h)) begin
        slot_t g;
        g = base_slot();
        g.be = 1'b1;
        g.eye = 1'(be_jobs[index].eye);
        g.x = COORD_W'(x);
        g.y = COORD_W'(y);
        for (int q = 0; q < GROUP_QUADS; q++) begin
          g.live_quads[q] = (x + 2 * q < tile_x * 16 + 16) && (x + 2 * q < dst_w);
        end
        g.scale = 2'(be_jobs[index].scale);
        g.ctx = CTX_W'(be_jobs[index].ctx);
        g.bind_bank = 1'(commit_bank[be_jobs[index].eye]);
        push_group(g);
      end
      count--;
      be_jobs[index].group++;
      if (be_jobs[index].group == 24) begin
        be_jobs[index].group = 0;
        be_jobs[index].tile++;
        be_tiles_done++;
        count = 0;
        if (be_jobs[index].tile == tiles_x * tiles_y) begin
          be_jobs[index].tile = 0;
          be_jobs[index].scale = $urandom_range(0, 3);
          be_jobs[index].eye = $urandom_range(0, 1);
        end
      end
    end
  endtask

  // a read of the pulsed context is out
  function automatic bit pulse_reads_out();
    foreach (pending[k]) begin
      if (pending[k].ctx == pulse_ctx) begin
        return 1'b1;
      end
    end
    return active_valid && (active.ctx == pulse_ctx);
  endfunction

  function automatic region_t find_region(longint unsigned addr, longint unsigned bytes,
                                          output bit found);
    region_t none;
    found = 1'b0;
    none = '{0, 0, 0, 0, 1'b1};
    foreach (regions[k]) begin
      if ((addr >= regions[k].base) && (addr + bytes <= regions[k].base + regions[k].size)) begin
        found = 1'b1;
        return regions[k];
      end
    end
    return none;
  endfunction

  // walker: prefetch per slice, row pairs by eye, writeback groups between them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        if (pf_done[e]) begin
          check(pf_state[e] == PF_SENT, $sformatf("prefetch done for eye %0d without a request", e));
          pf_state[e] = PF_READY;
          slice_spoiled[e][pf_slice[e]] = pulse_in_window[e];
        end
        if ((pf_state[e] == PF_SENT) && (pulse_ctx >= 0) && ctx_halted[pulse_ctx]) begin
          pulse_in_window[e] = 1'b1;
        end
      end

      if (pf_valid && pf_ready) begin
        pf_valid <= 1'b0;
      end
      if (!pf_valid || pf_ready) begin
        for (int e = 0; e < NUM_EYES; e++) begin
          if ((pf_state[e] == PF_NEED) && !(pf_valid && pf_ready && pf_req.eye == e[0])) begin
            bit frame_start;
            int bank;
            frame_start = (pf_slice[e] == 0);
            bank = frame_start ? 1 - commit_bank[e] : commit_bank[e];
            if (!frame_start || (bank_slots[e][bank] == 0)) begin
              pf_state[e] = PF_SENT;
              if (frame_start) begin
                eye_frame[e]++;
                if (rebind || !bound[e]) begin
                  bind_bank_random(e, bank);
                  bound[e] = 1'b1;
                  for (int k = 0; k < NUM_VTX_TILES; k++) begin
                    if ((int'(entry_tile[k].eye) == e) && (int'(entry_tile[k].bind_bank) == bank)) begin
                      entry_ready[k] = 1'b0;
                    end
                  end
                end else begin
                  bind_cfg[e][bank] = bind_cfg[e][1-bank];
                end
                commit_bank[e] = bank;
              end
              pf_valid <= 1'b1;
              pulse_in_window[e] = 1'b0;
              pf_req.eye <= 1'(e);
              pf_req.slice <= 8'(pf_slice[e]);
              pf_req.bank <= 1'(bank);
              break;
            end
          end
        end
      end

      // Clear a display slot as an owner change does, disabling it in both
      // banks while its quads are queued and in flight.
      if (owner_clears && ($urandom_range(0, 599) == 0)) begin
        int e;
        int l;
        e = $urandom_range(0, NUM_EYES - 1);
        l = $urandom_range(0, NUM_LAYERS - 1);
        if (bind_cfg[e][frame_bank[e]][l].enable && bind_cfg[e][frame_bank[e]][l].mesh_mode) begin
          bind_cfg[e][0][l].enable = 1'b0;
          bind_cfg[e][1][l].enable = 1'b0;
          clears++;
        end
      end

      if (slot_q.size() < queue_max) begin
        int  pick;
        bit  ready[NUM_EYES];
        bit  be_turn;
        pick = -1;
        for (int e = 0; e < NUM_EYES; e++) begin
          ready[e] = (frames_done[e] < frames_target)
                     && ((row_y[e] % 16 != 0) || (pf_state[e] == PF_READY));
          if ((frames_done[e] < frames_target) && (row_y[e] % 16 == 0)
              && (pf_state[e] != PF_READY) && count_waits) begin
            slice_waits++;
            eye_waits[e]++;
          end
        end
        be_turn = use_be && (be_tiles_done < be_tiles_target) && ($urandom_range(0, 3) == 0);
        if (!be_turn) begin
          if (ready[tie_eye]) begin
            pick = tie_eye;
          end else if (ready[1-tie_eye]) begin
            pick = 1 - tie_eye;
          end
        end
        if (pick >= 0) begin
          tie_eye = 1 - pick;
          if (row_y[pick] == 0) begin
            frame_bank[pick] = commit_bank[pick];
          end
          if (row_y[pick] % 16 == 0) begin
            pf_state[pick] = PF_NEED;
            pf_slice[pick] = (row_y[pick] + 16 >= height) ? 0 : (row_y[pick] / 16 + 1);
          end
          push_row_pair(pick);
          row_y[pick] += 2;
          if (row_y[pick] >= height) begin
            row_y[pick] = 0;
            frames_done[pick]++;
          end
        end else if (use_be && (be_tiles_done < be_tiles_target)) begin
          fetch_or_push($urandom_range(0, 1));
        end
      end

      // tile fetch handshake
      if (vtx_valid && vtx_ready) begin
        vtx_valid <= 1'b0;
      end
      if (vtx_done) begin
        check(fetch_busy && (int'(vtx_done_entry) == fetch_entry),
              $sformatf("tile entry %0d done without its request", vtx_done_entry));
        check(!(vtx_valid && !vtx_ready), "tile fetch done before its request was taken");
        fetch_busy = 1'b0;
        entry_ready[vtx_done_entry] = 1'b1;
      end
      used_pulses += int'(vtx_used);

      // offer queued slots
      if (in_valid && in_ready) begin
        exp_q.push_back(in_slot);
        exp_spoil_q.push_back(in_spoil);
        if (in_slot.be) begin
          bit held;
          held = 1'b0;
          for (int k = 0; k < NUM_VTX_TILES; k++) begin
            held |= entry_live[k] && entry_ready[k] && (entry_tile[k] == slot_tile(in_slot));
          end
          check(held, $sformatf("writeback slot (%0d,%0d) of context %0d sent without its tile",
                                in_slot.x, in_slot.y, in_slot.ctx));
          if (!held && vtx_trace) begin
            vtx_tile_t t;
            t = slot_tile(in_slot);
            $display("  slot tile (%0d,%0d) scale %0d eye %0d bank %0d ctx %0d %p", t.tile_x,
                     t.tile_y, t.scale, t.eye, t.bind_bank, t.ctx, in_slot);
            for (int k = 0; k < NUM_VTX_TILES; k++) begin
              $display("  entry %0d live %0d ready %0d tile (%0d,%0d) scale %0d eye %0d bank %0d ctx %0d",
                       k, entry_live[k], entry_ready[k], entry_tile[k].tile_x,
                       entry_tile[k].tile_y, entry_tile[k].scale, entry_tile[k].eye,
                       entry_tile[k].bind_bank, entry_tile[k].ctx);
            end
          end
          be_pending[in_slot.ctx]++;
          be_slots_sent++;
        end
        sent++;
      end
      if (!in_valid || in_ready) begin
        if ((slot_q.size() != 0) && ($urandom_range(0, 99) < in_pct)) begin
          in_valid <= 1'b1;
          in_slot  <= slot_q.pop_front();
          in_spoil <= slot_spoil_q.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready <= ($urandom_range(0, 99) < out_pct);

      // halt the pulsed context now and then, as a fault and a quick reset do
      if (pulse_ctx >= 0) begin
        if (pulse_left > 0) begin
          pulse_left--;
          if (pulse_left == 0) begin
            ctx_halted[pulse_ctx] <= 1'b0;
          end
        end else if (($urandom_range(0, 2999) == 0)
                     || (pulse_reads_out() && ($urandom_range(0, 59) == 0))) begin
          pulse_left = $urandom_range(20, 300);
          ctx_halted[pulse_ctx] <= 1'b1;
          pulses++;
        end
      end
    end
  end

  // read responder: in-order beats per read, reads returned out of order
  always @(posedge clk) begin
    if (rst_n) begin
      // A request is judged by the halts the design saw when it made it.
      halted_older = halted_last;
      drain_older = drain_last;
      halted_last = ctx_halted;
      drain_last = ctx_drain;
      if (rd_req_valid && !req_waiting) begin
        halted_before = halted_older;
        drain_before = drain_older;
      end
      req_waiting = rd_req_valid && !rd_req_ready;

      if (rd_req_valid && rd_req_ready) begin
        read_t           r;
        region_t         region;
        bit              found;
        longint unsigned bytes;
        r.addr = longint'(rd_req.addr);
        r.beats = int'(rd_req.len) + 1;
        r.tag = int'(rd_req.tag);
        r.due = cyc + longint'($urandom_range(lat_min, lat_max));
        if (int'(rd_req.ctx) == slow_ctx) begin
          r.due = cyc + longint'($urandom_range(slow_lat_min, slow_lat_max));
        end
        bytes = longint'(r.beats) * 32;
        r.err = inject_err && (err_vertex >= r.addr) && (err_vertex < r.addr + bytes);
        r.ctx = int'(rd_req.ctx);
        r.spoiled = 1'b0;
        region = find_region(r.addr, bytes, found);
        check(r.addr % 32 == 0, $sformatf("read at 0x%0h not aligned to 32 bytes", r.addr));
        check((r.addr % 4096) + bytes <= 4096,
              $sformatf("read at 0x%0h of %0d beats crosses 4 KB", r.addr, r.beats));
        check(found && !region.forbidden,
              $sformatf("read at 0x%0h of %0d beats outside every mesh in use", r.addr, r.beats));
        check(!halted_before[rd_req.ctx] && !drain_before[rd_req.ctx],
              $sformatf("mesh read at 0x%0h for halted or resetting context %0d", r.addr,
                        rd_req.ctx));
        check(!found || (!halted_before[region.ctx] && !drain_before[region.ctx]),
              $sformatf("mesh read at 0x%0h of a layer of halted or resetting context %0d",
                        r.addr, region.ctx));
        begin
          int outstanding;
          outstanding = 1 + int'(active_valid && (active.ctx == r.ctx));
          foreach (pending[k]) begin
            outstanding += int'(pending[k].ctx == r.ctx);
          end
          check(outstanding <= 2, $sformatf("context %0d has %0d mesh reads out", r.ctx,
                                            outstanding));
          check(rd_req.rt || (outstanding == 1), $sformatf(
                "writeback mesh read of context %0d beside %0d reads of its own", r.ctx,
                outstanding - 1));
        end
        if (rd_req.rt) begin
          check(found && (int'(rd_req.ctx) == region.ctx),
                $sformatf("display mesh read at 0x%0h in context %0d", r.addr, rd_req.ctx));
        end else begin
          check(fetch_busy && (entry_tile[fetch_entry].ctx == rd_req.ctx),
                $sformatf("writeback mesh read at 0x%0h in context %0d without its tile fetch",
                          r.addr, rd_req.ctx));
          if (fetch_busy && found) begin
            vtx_tile_t t;
            t = entry_tile[fetch_entry];
            for (int l = 0; l < NUM_LAYERS; l++) begin
              if (longint'(bind_cfg[t.eye][t.bind_bank][l].mesh_base) == region.base) begin
                check(!entry_cleared[fetch_entry][l], $sformatf(
                      "writeback mesh read at 0x%0h of layer %0d, cleared for its tile", r.addr,
                      l));
                cleared_reads_checked++;
              end
            end
          end
        end
        foreach (pending[k]) begin
          check(pending[k].tag != r.tag, $sformatf("read tag %0d reused while in flight", r.tag));
        end
        if (active_valid) begin
          check(active.tag != r.tag, $sformatf("read tag %0d reused while in flight", r.tag));
        end
        pending.push_back(r);
        reads++;
        // count display reads of each vertex in each frame of its eye
        if (rd_req.rt && found) begin
          rt_beats += r.beats;
          for (int k = 0; k < r.beats; k++) begin
            longint unsigned key;
            key = (longint'(eye_frame[region.eye]) << 44) | (r.addr + 32 * longint'(k));
            if (vertex_reads.exists(key)) begin
              vertex_reads[key]++;
              reread_vertices++;
            end else begin
              vertex_reads[key] = 1;
            end
          end
        end
        read_errors += int'(r.err);
      end
      rd_req_ready <= ($urandom_range(0, 99) < req_pct);

      // a halt while a read is out loses its data
      foreach (pending[k]) begin
        if (ctx_halted[pending[k].ctx]) begin
          pending[k].spoiled = 1'b1;
        end
      end
      if (active_valid && ctx_halted[active.ctx]) begin
        active.spoiled = 1'b1;
      end

      if (rd_rsp_valid) begin
        check(rd_rsp_ready, "mesh response not taken");
        active_beat++;
        if (active_beat == active.beats) begin
          active_valid = 1'b0;
        end
      end
      if (!active_valid && (pending.size() != 0)) begin
        int choice;
        int seen;
        choice = -1;
        seen = 0;
        for (int k = 0; k < pending.size() && seen < 4; k++) begin
          if (pending[k].due <= cyc) begin
            seen++;
            if ((choice < 0) || ($urandom_range(0, 1) == 0)) begin
              choice = k;
            end
          end
        end
        if (choice >= 0) begin
          active = pending[choice];
          pending.delete(choice);
          active_valid = 1'b1;
          active_beat = 0;
        end
      end
      rd_rsp_valid <= 1'b0;
      if (active_valid && ($urandom_range(0, 99) < rsp_pct)) begin
        rd_rsp_t         rsp;
        longint unsigned beat_addr;
        beat_addr = active.addr + 32 * longint'(active_beat);
        for (int w = 0; w < 8; w++) begin
          rsp.data[32*w+:32] = active.spoiled ? $urandom() : read_word(beat_addr + 4 * w);
        end
        spoiled_reads += int'(active.spoiled && (active_beat == 0));
        rsp.tag = 8'(active.tag);
        rsp.ctx = CTX_W'($urandom());
        rsp.resp = active.err ? ((active.addr % 64 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR)
                              : AXI_RESP_OKAY;
        rsp.last = (active_beat == active.beats - 1);
        rd_rsp_valid <= 1'b1;
        rd_rsp <= rsp;
      end
    end
  end

  // compare every output slot with the positions the rules give
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      slot_t s;
      check(exp_q.size() != 0, "output without input");
      if (exp_q.size() != 0) begin
        slot_t want_slot;
        bit    release_want;
        bit    release_may;
        bind_t b;
        bit    mesh_slot;
        s = exp_q.pop_front();
        release_may = exp_spoil_q.pop_front();
        bank_slots[s.eye][s.bind_bank]--;
        if (s.be) begin
          be_pending[s.ctx]--;
        end
        b = bind_cfg[s.eye][s.bind_bank][s.layer];
        mesh_slot = mesh_sampled(s);
        release_want = expect_released(s);

        // A halt of the owner during the slice's reads may release its slots.
        release_may = release_may && mesh_sampled(s) && (int'(s.ctx) == pulse_ctx)
                      && !release_want;
        if (release_may && out.slot.released) begin
          release_want = 1'b1;
          released_allowed++;
        end
        want_slot = s;
        want_slot.released = release_want;
        check(out.slot == want_slot, $sformatf(
              "slot (%0d,%0d) eye %0d layer %0d be %0d: fields changed, released %0d want %0d",
              s.x, s.y, s.eye, s.layer, s.be, out.slot.released, release_want));
        released_seen += int'(out.slot.released);
        released_expected += int'(expect_released(s));
        if (!release_want) begin
          for (int i = 0; i < NUM_SAMPLES; i++) begin
            int want_x;
            int want_y;
            bit sat;
            int got_x;
            int got_y;
            expect_position(s, i, want_x, want_y, sat);
            saturated += int'(sat);
            got_x = int'($signed(out.pos[i].x));
            got_y = int'($signed(out.pos[i].y));
            if ((got_x != want_x) || (got_y != want_y)) begin
              check(0, $sformatf(
                    "sample %0d of (%0d,%0d) group %0d quad %0d eye %0d layer %0d be %0d scale %0d mesh %0d: got (%0d,%0d) want (%0d,%0d)",
                    i, s.x, s.y, s.group, s.quad, s.eye, s.layer, s.be, s.scale, mesh_slot,
                    got_x, got_y, want_x, want_y));
            end
          end
          if (mesh_slot) begin
            mesh_checked++;
            cleared_checked += int'(!b.enable);
            be_mesh_checked += int'(s.be);
          end else begin
            centre_checked++;
            group_checked += int'(s.group);
          end
        end
      end
      received++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
    end
    if (cyc > WATCHDOG) begin
      $display("ERROR cycle watchdog: %0d cycles, %0d slots sent, %0d checked", cyc, sent,
               received);
      $display("TEST FAILED");
      $finish;
    end
  end

  // clear the walker and the memory side for a fresh start after reset
  task automatic clear_state();
    slot_q.delete();
    exp_q.delete();
    pending.delete();
    vertex_reads.delete();
    slot_spoil_q.delete();
    exp_spoil_q.delete();
    active_valid = 1'b0;
    for (int e = 0; e < NUM_EYES; e++) begin
      row_y[e] = 0;
      pf_state[e] = PF_NEED;
      pf_slice[e] = 0;
      bank_slots[e][0] = 0;
      bank_slots[e][1] = 0;
      pulse_in_window[e] = 1'b0;
      for (int k = 0; k < 256; k++) begin
        slice_spoiled[e][k] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      be_pending[c] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      be_jobs[k].group = 0;
    end
    for (int k = 0; k < NUM_VTX_TILES; k++) begin
      entry_live[k] = 1'b0;
      entry_ready[k] = 1'b0;
      entry_cleared[k] = '0;
    end
    fetch_busy = 1'b0;
    be_slots_sent = 0;
    used_pulses = 0;
    in_valid <= 1'b0;
    pf_valid <= 1'b0;
    vtx_valid <= 1'b0;
    rd_rsp_valid <= 1'b0;
  endtask

  // reset with slots, prefetches and reads in flight
  task automatic mid_reset();
    $display("cycle %0d: reset with %0d slots and %0d reads in flight", cyc, exp_q.size(),
             pending.size() + int'(active_valid));
    rst_n <= 1'b0;
    @(posedge clk);
    clear_state();
    repeat (3) begin
      @(posedge clk);
      check(!out_valid && !in_ready && !pf_ready && (pf_done == '0) && !rd_req_valid
            && !vtx_ready && !vtx_done && !vtx_used,
            "a port is active during reset");
    end
    rst_n <= 1'b1;
  endtask

  task automatic run_until_done();
    longint next_report;
    next_report = cyc + 20000;
    while (((frames_done[0] < frames_target) || (frames_done[1] < frames_target)
            || (use_be && (be_tiles_done < be_tiles_target)) || (slot_q.size() != 0)
            || (exp_q.size() != 0) || in_valid) && (cyc < WATCHDOG)) begin
      @(posedge clk);
      if (cyc >= next_report) begin
        $display("cycle %0d: frames %0d/%0d, %0d tiles, %0d slots checked, %0d reads", cyc,
                 frames_done[0], frames_done[1], be_tiles_done, received, reads);
        $fflush();
        next_report += 20000;
      end
    end
  endtask

  task automatic setup_owners();
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      slot_owner[s].valid = ($urandom_range(0, 7) != 0);
      slot_owner[s].ctx = CTX_W'($urandom_range(0, 3));
    end
    slot_owner[0].valid = 1'b1;
    slot_owner[NUM_LAYERS].valid = 1'b1;
  endtask

  initial begin
    int start_cycle;
    int start_received;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "mesh_pos";
    end
    errors = 0;
    cyc = 0;
    sent = 0;
    received = 0;
    mesh_checked = 0;
    centre_checked = 0;
    group_checked = 0;
    be_mesh_checked = 0;
    saturated = 0;
    released_seen = 0;
    released_expected = 0;
    reads = 0;
    read_errors = 0;
    rt_beats = 0;
    reread_vertices = 0;
    mesh_layer_pixels = 0;
    output_pixels = 0;
    slice_waits = 0;
    eye_waits[0] = 0;
    eye_waits[1] = 0;
    slow_ctx = -1;
    slow_lat_min = 0;
    slow_lat_max = 0;
    pulse_ctx = -1;
    pulse_layer = 0;
    pulse_left = 0;
    pulses = 0;
    spoiled_reads = 0;
    be_stopped_slots = 0;
    released_allowed = 0;
    req_waiting = 1'b0;
    halted_last = '0;
    halted_older = '0;
    drain_last = '0;
    drain_older = '0;
    halted_before = '0;
    drain_before = '0;
    count_waits = 0;
    tie_eye = 0;
    be_tiles_done = 0;
    fetches = 0;
    clear_tiles = 1'b0;
    cleared_layers = '0;
    be_skip_layers = '0;
    cleared_fetches = 0;
    cleared_reads_checked = 0;
    vtx_trace = $test$plusargs("VTX_TRACE");
    next_base = 64'h00_8123_4000;
    err_base = 0;
    inject_err = 1'b0;
    owner_clears = 1'b0;
    clears = 0;
    cleared_checked = 0;
    for (int e = 0; e < NUM_EYES; e++) begin
      frames_done[e] = 0;
      eye_frame[e] = 0;
      frame_bank[e] = 1;
      commit_bank[e] = 1;
      bound[e] = 1'b0;
    end
    be_jobs[0] = '{eye: 0, scale: 0, ctx: 5, tile: 0, group: 0};
    be_jobs[1] = '{eye: 1, scale: 2, ctx: 6, tile: 0, group: 0};
    clear_state();

    // defaults, then the test's own choices
    width = 96;
    height = 64;
    use_mesh_layers = 1'b1;
    rebind = 1'b1;
    use_be = 1'b0;
    lat_min = 4;
    lat_max = 120;
    in_pct = 70;
    out_pct = 60;
    req_pct = 70;
    rsp_pct = 80;
    queue_max = 48;
    frames_target = 6;
    be_tiles_target = 0;
    case (test_name)
      "mesh_pos": begin
        width = 112;
        use_mesh_layers = 1'b0;
        use_be = 1'b1;
        be_tiles_target = 60;
      end
      "mesh_rt": begin
        frames_target = 8;
      end
      "mesh_wide": begin
        width = 2160;
        height = 32;
        frames_target = 2;
        in_pct = 100;
        out_pct = 100;
        req_pct = 100;
        rsp_pct = 100;
        lat_min = 100;
        lat_max = 300;
      end
      "mesh_bank": begin
        lat_min = 1;
        lat_max = 6;
        in_pct = 100;
        out_pct = 15;
        req_pct = 100;
        rsp_pct = 100;
        queue_max = 300;
        frames_target = 6;
      end
      "mesh_halt": begin
        frames_target = 6;
      end
      "mesh_halt_be": begin
        width = 80;
        use_be = 1'b1;
        be_tiles_target = 150;
        frames_target = 4;
        be_jobs[1].ctx = 4;
      end
      "mesh_slow": begin
        width = 2160;
        height = 32;
        frames_target = 2;
        lat_min = 50;
        lat_max = 150;
        slow_ctx = 4;
        slow_lat_min = 4000;
        slow_lat_max = 5000;
      end
      "mesh_be": begin
        width = 80;
        use_be = 1'b1;
        be_tiles_target = 150;
        frames_target = 4;
      end
      "mesh_be_cleared": begin
        width = 80;
        use_be = 1'b1;
        be_tiles_target = 150;
        frames_target = 4;
        clear_tiles = 1'b1;
      end
      "mesh_owner": begin
        owner_clears = 1'b1;
        frames_target = 8;
        queue_max = 300;
        out_pct = 30;
      end
      "mesh_err": begin
        inject_err = 1'b1;
        use_be = 1'b1;
        be_tiles_target = 80;
        rebind = 1'b0;
        frames_target = 4;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    void'($value$plusargs("HEIGHT=%d", height));
    $display("test %s: panel %0dx%0d, %0d frames, %0d writeback tiles, mesh layers %0d", test_name,
             width, height, frames_target, be_tiles_target, use_mesh_layers);

    glb = '0;
    glb.width = COORD_W'(width);
    glb.height = COORD_W'(height);
    bind_cfg = '0;
    ctx_halted = '0;
    ctx_drain = '0;
    setup_owners();
    if ((test_name == "mesh_halt") || (test_name == "mesh_halt_be")) begin
      int halted_layer;
      int drain_layer;
      halted_layer = $urandom_range(0, 3);
      drain_layer = $urandom_range(0, 3);
      for (int e = 0; e < NUM_EYES; e++) begin
        slot_owner[NUM_LAYERS*e+halted_layer] = '{valid: 1'b1, ctx: CTX_W'(6)};
        slot_owner[NUM_LAYERS*(1-e)+drain_layer] = '{valid: 1'b1, ctx: CTX_W'(7)};
      end
      ctx_halted[6] = 1'b1;
      ctx_drain[7] = 1'b1;
      $display("context 6 halted on layer %0d, context 7 resetting on layer %0d", halted_layer,
               drain_layer);

      // context 5 owns another layer of eye 0 and is halted in short pulses
      if (test_name == "mesh_halt") begin
        do begin
          pulse_layer = $urandom_range(0, 3);
        end while ((pulse_layer == halted_layer) || (pulse_layer == drain_layer));
        pulse_ctx = 5;
        slot_owner[pulse_layer] = '{valid: 1'b1, ctx: CTX_W'(5)};
        $display("context 5 halted in pulses on layer %0d of eye 0", pulse_layer);
      end
    end
    if (slow_ctx >= 0) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        slot_owner[l] = '{valid: 1'b1, ctx: CTX_W'(slow_ctx)};
        slot_owner[NUM_LAYERS+l] = '{valid: 1'b1, ctx: CTX_W'(l)};
      end
      $display("context %0d answers in %0d to %0d cycles and owns every layer of eye 0, three in mesh mode",
               slow_ctx, slow_lat_min, slow_lat_max);
    end
    if (inject_err) begin
      err_eye = 0;
      err_layer = $urandom_range(0, 3);
      err_row = $urandom_range(1, height / 16);
      err_col = $urandom_range(0, width / 16);
      slot_owner[NUM_LAYERS*err_eye+err_layer].valid = 1'b1;
      bind_layer(err_eye, 0, err_layer, 1'b1, 1'b1);
      err_base = bind_cfg[err_eye][0][err_layer].mesh_base;
      bind_cfg[err_eye][1][err_layer] = bind_cfg[err_eye][0][err_layer];
      err_vertex = err_base + (longint'(err_row) * (width / 16 + 1) + err_col) * 32;
      $display("error on vertex (%0d,%0d) of eye %0d layer %0d at 0x%0h", err_col, err_row,
               err_eye, err_layer, err_vertex);
    end
    rst_n = 1'b0;
    rd_req_ready = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // random traffic with backpressure on every port
    if ((test_name == "mesh_rt") || (test_name == "mesh_pos")) begin
      repeat (3000) @(posedge clk);
      while (use_mesh_layers && (pending.size() == 0) && (cyc < WATCHDOG)) begin
        @(posedge clk);
      end
      mid_reset();
      for (int e = 0; e < NUM_EYES; e++) begin
        frames_done[e] = 0;
      end
    end
    run_until_done();

    // full rate: no slice may wait for its mesh once both eyes run
    if ((test_name == "mesh_rt") || (test_name == "mesh_wide") || (slow_ctx >= 0)) begin
      in_pct = 100;
      out_pct = 100;
      req_pct = 100;
      rsp_pct = 100;
      if (slow_ctx < 0) begin
        lat_min = 100;
        lat_max = 300;
      end
      // Answer reads within 120 cycles on the 96-pixel panel, because its
      // slices of group slots can take less than 300 cycles. A context has
      // two mesh reads, so the 120 cycles are shared out over the round trips
      // that the busiest context needs for the two rows of slice 0.
      if (width < 256) begin
        int round_trips;
        round_trips = slice0_round_trips();
        lat_max = 120 / round_trips;
        lat_min = (lat_max < 20) ? lat_max : 20;
        $display("full rate: reads answered in %0d to %0d cycles, %0d round trips for slice 0",
                 lat_min, lat_max, round_trips);
      end
      queue_max = 8;
      rebind = 1'b0;
      frames_target += 2;
      start_received = received;
      start_cycle = int'(cyc);
      repeat (400) @(posedge clk);
      count_waits = 1;
      run_until_done();
      count_waits = 0;
      $display("full rate: %0d slots in %0d cycles, %0d cycles a slice waited for its mesh",
               received - start_received, int'(cyc) - start_cycle, slice_waits);
      if (slow_ctx < 0) begin
        check(slice_waits == 0, "a slice waited for its mesh at full rate");
      end else begin
        $display("eye 0 waited %0d cycles and eye 1 %0d cycles for their mesh", eye_waits[0],
                 eye_waits[1]);
        check(eye_waits[0] > 0, "the slow context never held its own eye");
        check(eye_waits[1] == 0, "the slow context held the other eye's mesh");
      end
    end

    // let the prefetch of the next frame finish its reads
    repeat (20) @(posedge clk);
    for (int k = 0; k < 200000; k++) begin
      if ((pending.size() == 0) && !active_valid && (pf_state[0] != PF_SENT)
          && (pf_state[1] != PF_SENT)) begin
        break;
      end
      @(posedge clk);
    end
    check(cyc < WATCHDOG, "cycle watchdog expired");
    check(exp_q.size() == 0, "slots left inside");
    check((pending.size() == 0) && !active_valid, "reads left unanswered");
    check(centre_checked > 0, "no pixel-centre slot was checked");
    check(group_checked > 0, "no group slot was checked");
    if (use_mesh_layers) begin
      check(mesh_checked > 0, "no mesh slot was checked");
      check(saturated > 0, "no position saturated");
      check(reads > 0, "no mesh was read");
    end else begin
      check(reads == 0, "a mesh was read with no layer in mesh mode");
    end
    if (use_be && use_mesh_layers) begin
      check(be_mesh_checked > 0, "no writeback mesh slot was checked");
    end
    if (use_be) begin
      $display("%0d tile fetches, %0d writeback slots sent, %0d handed back by the mesh stage",
               fetches, be_slots_sent, used_pulses);
      check(fetches > 0, "no writeback tile was fetched");
      check(used_pulses == be_slots_sent, "writeback slots and entry hand-backs differ");
    end
    if (clear_tiles) begin
      $display("%0d tile fetches with a cleared mesh-mode layer, %0d writeback reads checked against the cleared layers",
               cleared_fetches, cleared_reads_checked);
      check(cleared_fetches > 0, "no tile fetch cleared a mesh-mode layer");
      check(cleared_reads_checked > 0, "no writeback read was checked");
    end
    if (owner_clears) begin
      $display("%0d slots cleared, %0d mesh slots checked after their slot was cleared", clears,
               cleared_checked);
      check(cleared_checked > 0, "no mesh slot was in flight when its slot was cleared");
    end
    if (inject_err) begin
      check(read_errors > 0, "no read returned an error");
      check(released_expected > 0, "no slot used the failed rows");
    end
    check(released_seen == released_expected + released_allowed,
          "released slots differ from the failed rows");
    if (mesh_layer_pixels > 0) begin
      $display("display vertex bytes %0d over %0d pixels of mesh-mode layers, %0.4f bytes per pixel",
               rt_beats * 32, mesh_layer_pixels, real'(rt_beats * 32) / real'(mesh_layer_pixels));
      $display("display vertex bytes per output pixel %0.4f over %0d pixels",
               real'(rt_beats * 32) / real'(output_pixels), output_pixels);
    end
    $display("%0d display vertex reads repeated within a frame", reread_vertices);
    if (pulse_ctx >= 0) begin
      $display("%0d halt pulses, %0d reads lost to them, %0d slots released after them", pulses,
               spoiled_reads, released_allowed);
      check(spoiled_reads > 0, "no read was out during a halt pulse");
    end
    if (test_name == "mesh_halt_be") begin
      $display("%0d writeback slots of mesh-mode layers of halted or resetting owners",
               be_stopped_slots);
      check(be_stopped_slots > 0, "no writeback tile met a halted or resetting owner's mesh");
    end
    if (!inject_err && (pulse_ctx < 0)) begin
      check(reread_vertices == 0, "a display vertex was read twice in one frame");
    end
    $display("%0d mesh slots (%0d writeback), %0d pixel-centre slots (%0d group slots), %0d saturated values",
             mesh_checked, be_mesh_checked, centre_checked, group_checked, saturated);
    $display("%0d reads, %0d with errors, %0d slots released, %0d errors", reads, read_errors,
             released_seen, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
