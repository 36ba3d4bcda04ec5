// Constrained-random isolation frames

  localparam int RISO_WB_CTX = 4;
  localparam int RISO_EXPECTS = 4;
  localparam int RISO_NONE = 0;
  localparam int RISO_SLICE = 1;
  localparam int RISO_FRAME = 2;
  localparam int RISO_LOOSE = 3;
  localparam int RISO_STREAM_MAX = 3000;
  localparam int RISO_LATENCY_MAX = 400;
  localparam int RISO_FILL_BYTES = 64;
  localparam int RISO_MSHR_CAP = 32;
  localparam int RISO_FIRST_PIXEL = 300;
  localparam int RISO_LEAD_SCAN = 5;
  localparam bit [1:0] RISO_DECERR = 2'b11;

  // expectations of each eye, composition before sharpen and the frame shown
  ref_eye_t    riso_cfg[2][RISO_EXPECTS];
  int          riso_wide[2][RISO_EXPECTS][];
  bit          riso_prot[2][RISO_EXPECTS][];
  int unsigned riso_pix[2][RISO_EXPECTS][];

  // frame plan of each eye
  int          riso_cur[2];
  int          riso_next[2];
  int          riso_skip_until[2];
  int          riso_hold_from[2];
  int          riso_change_kind[2];
  int          riso_change_frame[2];
  int          riso_change_old[2];
  int          riso_change_new[2][$];
  bit          riso_halted[8];
  int          riso_out_cap[8];
  int          riso_frame_fill[2][$];
  int          riso_frames_skipped = 0;
  int          riso_sustained_episodes = 0;
  int          riso_sustained_fill = 0;
  int          riso_over_budget_fill = 0;

  // ---------------------------------------------------------------------------
  // expected frames

  function automatic ref_eye_t riso_cfg_now(input int eye);
    ref_eye_t cfg = env.active_cfg[eye];
    for (int c = 0; c < 8; c++) begin
      cfg.ctx_halted[c] = riso_halted[c];
    end
    return cfg;
  endfunction

  // Sharpen a composition and blank its protected pixels unless the display is secure.
  function automatic void riso_finish(input ref_eye_t cfg, input int wide[], input bit prot[],
                                     output int unsigned pix[]);
    bit prot_out[];
    slr_ref_pkg::sharpen_frame(cfg, wide, prot, pix, prot_out);
    if (!env.disp_secure) begin
      foreach (pix[i]) begin
        if (prot_out[i]) begin
          pix[i] = 0;
        end
      end
    end
  endfunction

  function automatic void riso_expect(input int eye, input int index, input ref_eye_t cfg);
    int wide[];
    bit prot[];
    int unsigned pix[];
    random_compose(cfg, wide, prot);
    riso_finish(cfg, wide, prot, pix);
    riso_cfg[eye][index] = cfg;
    riso_wide[eye][index] = wide;
    riso_prot[eye][index] = prot;
    riso_pix[eye][index] = pix;
  endfunction

  // Show the slots released in a frame in their owners' fill colours, rows
  // above line "first" with the old configuration and the rest with the new.
  // Returns 0 when the frame has no released slot.
  function automatic bit riso_release(input int eye, input int frame, input ref_eye_t old_cfg,
                                      input ref_eye_t new_cfg, input int first, inout int wide[],
                                      inout bit prot[]);
    byte unsigned mask[];
    int width = new_cfg.width;
    int height = new_cfg.height;
    if (env.release_mask(eye, frame, width, height, mask) == 0) begin
      return 1'b0;
    end
    for (int p = 0; p < width * height; p++) begin
      int d[3];
      bit pixel_prot;
      int x = p % width;
      int y = p / width;
      if (mask[p] == 0) begin
        continue;
      end
      env.compose_released((y < first) ? old_cfg : new_cfg, x, y, mask[p][3:0], d, pixel_prot);
      prot[p] = pixel_prot;
      for (int c = 0; c < 3; c++) begin
        wide[3*p+c] = d[c];
      end
    end
    return 1'b1;
  endfunction

  // Expected frame of one expectation with the frame's released slots.
  function automatic void riso_frame_pix(input int eye, input int frame, input int index,
                                         output int unsigned pix[]);
    int wide[] = riso_wide[eye][index];
    bit prot[] = riso_prot[eye][index];
    if (riso_release(eye, frame, riso_cfg[eye][index], riso_cfg[eye][index], 0, wide, prot)) begin
      riso_finish(riso_cfg[eye][index], wide, prot, pix);
    end else begin
      pix = riso_pix[eye][index];
    end
  endfunction

  // Take the old composition above line "first" and the new one from it.
  function automatic void riso_merge(input int eye, input int frame, input int old_index,
                                    input int new_index, input int first,
                                    output int unsigned pix[]);
    int wide[];
    bit prot[];
    int width = riso_cfg[eye][new_index].width;
    int height = riso_cfg[eye][new_index].height;
    int start = (first < 0) ? 0 : first;
    wide = riso_wide[eye][old_index];
    prot = riso_prot[eye][old_index];
    for (int p = start * width; p < width * height; p++) begin
      prot[p] = riso_prot[eye][new_index][p];
      for (int c = 0; c < 3; c++) begin
        wide[3*p+c] = riso_wide[eye][new_index][3*p+c];
      end
    end
    void'(riso_release(eye, frame, riso_cfg[eye][old_index], riso_cfg[eye][new_index], start, wide,
                       prot));
    riso_finish(riso_cfg[eye][new_index], wide, prot, pix);
  endfunction

  // ---------------------------------------------------------------------------
  // frame checks

  function automatic void riso_account(input int eye, input int frame, input int mismatches,
                                      input int fill_beats, input int undefined_lines,
                                      input string what);
    riso_frame_fill[eye].push_back(fill_beats);
    random_account(eye, frame, mismatches, fill_beats, undefined_lines, what);
  endfunction

  // Count the underrun beats of a frame that is not compared.
  function automatic void riso_skip(input int eye, input int frame);
    int unsigned seen[];
    int fill_beats = 0;
    if (!random_get(eye, frame, seen)) begin
      return;
    end
    env.checks_done++;
    if (seen.size() != random_width * random_height) begin
      env.check_fail($sformatf("seed %0d episode %0d eye %0d frame %0d holds %0d pixels, expected %0d",
                               random_seed, random_episode, eye, frame, seen.size(),
                               random_width * random_height));
      return;
    end
    for (int i = 0; i < seen.size(); i += 2) begin
      if (seen[i] == env.underrun_color && seen[i+1] == env.underrun_color) begin
        fill_beats++;
      end
    end
    riso_frames_skipped++;
    riso_frame_fill[eye].push_back(fill_beats);
    random_fill_list[eye] = {random_fill_list[eye], $sformatf(" %0d", fill_beats)};
    note($sformatf("seed %0d episode %0d eye %0d frame %0d not compared (halt in flight), %0d underrun beats",
                   random_seed, random_episode, eye, frame, fill_beats));
  endfunction

  function automatic void riso_check_one(input int eye, input int frame, input int index);
    int unsigned seen[];
    int unsigned pix[];
    int fill_beats;
    int undefined_lines;
    int mismatches;
    if (!random_get(eye, frame, seen)) begin
      return;
    end
    riso_frame_pix(eye, frame, index, pix);
    mismatches = random_compare(eye, frame, seen, pix,
                                riso_cfg[eye][index].sharp_en, 1'b0, fill_beats, undefined_lines);
    riso_account(eye, frame, mismatches, fill_beats, undefined_lines,
                $sformatf("expectation %0d", index));
  endfunction

  // A pose commit switches at a slice start of the two frames after the
  // request, to one of the candidate poses.
  function automatic void riso_check_slice(input int eye);
    int frame = riso_change_frame[eye];
    int slices = random_height / RANDOM_SLICE_LINES;
    int unsigned seen[2][];
    int unsigned pix[];
    int best_misses = -1;
    int best_new = riso_change_new[eye][0];
    int best_split = 0;
    bit found = 1'b0;
    int fill_beats[2];
    int undefined_lines[2];

    if (!random_get(eye, frame, seen[0]) || !random_get(eye, frame + 1, seen[1])) begin
      riso_cur[eye] = best_new;
      return;
    end
    foreach (riso_change_new[eye][n]) begin
      int index = riso_change_new[eye][n];
      for (int s = 0; s <= 2 * slices && !found; s++) begin
        int misses = 0;
        for (int f = 0; f < 2; f++) begin
          riso_merge(eye, frame + f, riso_change_old[eye], index,
                     RANDOM_SLICE_LINES * (s - f * slices), pix);
          misses += random_compare(eye, frame + f, seen[f], pix, riso_cfg[eye][index].sharp_en,
                                   1'b1, fill_beats[f], undefined_lines[f]);
        end
        if (misses == 0) begin
          found = 1'b1;
          best_new = index;
          best_split = s;
        end else if (best_misses < 0 || misses < best_misses) begin
          best_misses = misses;
          best_new = index;
          best_split = s;
        end
      end
      if (found) begin
        break;
      end
    end

    if (found) begin
      note($sformatf("seed %0d episode %0d eye %0d: expectation %0d from slice %0d of frame %0d",
                     random_seed, random_episode, eye, best_new, best_split % slices,
                     frame + best_split / slices));
    end else begin
      $display("seed %0d episode %0d eye %0d: no slice split of frames %0d and %0d matches any candidate, closest expectation %0d at slice %0d with %0d pixels",
               random_seed, random_episode, eye, frame, frame + 1, best_new, best_split,
               best_misses);
    end
    for (int f = 0; f < 2; f++) begin
      int misses;
      riso_merge(eye, frame + f, riso_change_old[eye], best_new,
                 RANDOM_SLICE_LINES * (best_split - f * slices), pix);
      misses = random_compare(eye, frame + f, seen[f], pix, riso_cfg[eye][best_new].sharp_en,
                              found, fill_beats[f], undefined_lines[f]);
      riso_account(eye, frame + f, misses, fill_beats[f], undefined_lines[f], "pose commit");
    end
    riso_cur[eye] = best_new;
    for (int l = 0; l < 4; l++) begin
      env.active_cfg[eye].layer[l].h = riso_cfg[eye][best_new].layer[l].h;
    end
  endfunction

  // A binding commit with its pose switches whole frames, at one of the
  // three frames from the request on.
  function automatic void riso_check_frame(input int eye);
    int frame = riso_change_frame[eye];
    int old_index = riso_change_old[eye];
    int new_index = riso_change_new[eye][0];
    int unsigned seen[3][];
    int unsigned old_pix[3][];
    int unsigned new_pix[3][];
    int misses_old[3];
    int misses_new[3];
    int fill_old[3];
    int fill_new[3];
    int undefined_old[3];
    int undefined_new[3];
    int best = -1;
    int best_misses = 0;

    for (int f = 0; f < 3; f++) begin
      if (!random_get(eye, frame + f, seen[f])) begin
        riso_cur[eye] = new_index;
        return;
      end
      riso_frame_pix(eye, frame + f, old_index, old_pix[f]);
      riso_frame_pix(eye, frame + f, new_index, new_pix[f]);
      misses_old[f] = random_compare(eye, frame + f, seen[f], old_pix[f],
                                     riso_cfg[eye][old_index].sharp_en, 1'b1, fill_old[f],
                                     undefined_old[f]);
      misses_new[f] = random_compare(eye, frame + f, seen[f], new_pix[f],
                                     riso_cfg[eye][new_index].sharp_en, 1'b1, fill_new[f],
                                     undefined_new[f]);
    end
    for (int k = 0; k < 3; k++) begin
      int misses = 0;
      for (int f = 0; f < 3; f++) begin
        misses += (f < k) ? misses_old[f] : misses_new[f];
      end
      if (best < 0 || misses < best_misses) begin
        best = k;
        best_misses = misses;
      end
    end
    if (best_misses == 0) begin
      note($sformatf("seed %0d episode %0d eye %0d: binding and pose switch at frame %0d",
                     random_seed, random_episode, eye, frame + best));
    end else begin
      $display("seed %0d episode %0d eye %0d: no frame of %0d to %0d switches the binding whole, closest at frame %0d with %0d pixels",
               random_seed, random_episode, eye, frame, frame + 2, frame + best, best_misses);
    end
    for (int f = 0; f < 3; f++) begin
      int misses;
      int fill_beats;
      int undefined_lines;
      int index = (f < best) ? old_index : new_index;
      int unsigned pix[];
      if (f < best) begin
        pix = old_pix[f];
      end else begin
        pix = new_pix[f];
      end
      misses = random_compare(eye, frame + f, seen[f], pix,
                              riso_cfg[eye][index].sharp_en, best_misses == 0, fill_beats,
                              undefined_lines);
      riso_account(eye, frame + f, misses, fill_beats, undefined_lines, "binding commit");
    end
    riso_cur[eye] = new_index;
  endfunction

  function automatic void riso_check_change(input int eye);
    case (riso_change_kind[eye])
      RISO_SLICE: riso_check_slice(eye);
      RISO_FRAME: riso_check_frame(eye);
      default: begin
        for (int f = 0; f < 3; f++) begin
          riso_skip(eye, riso_change_frame[eye] + f);
        end
        riso_cur[eye] = riso_change_new[eye][0];
      end
    endcase
    riso_change_kind[eye] = RISO_NONE;
    riso_change_new[eye].delete();
  endfunction

  function automatic int riso_window(input int eye);
    return (riso_change_kind[eye] == RISO_SLICE) ? 2 : 3;
  endfunction

  // Check every frame that has ended and whose expectation is known.
  function automatic void riso_service();
    for (int e = 0; e < 2; e++) begin
      int frame = riso_next[e];
      if (!random_eyes[e] || frame >= frames_of(e)) begin
        continue;
      end
      if (riso_change_kind[e] != RISO_NONE && frame >= riso_change_frame[e]) begin
        if (riso_change_new[e].size() != 0 &&
            frames_of(e) >= riso_change_frame[e] + riso_window(e)) begin
          int last = riso_change_frame[e] + riso_window(e);
          riso_check_change(e);
          riso_next[e] = last;
        end
      end else if (frame < riso_hold_from[e]) begin
        if (frame < riso_skip_until[e]) begin
          riso_skip(e, frame);
        end else begin
          riso_check_one(e, frame, riso_cur[e]);
        end
        riso_next[e]++;
      end
    end
  endfunction

  task automatic riso_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      riso_service();
    end
  endtask

  task automatic riso_until_frames(input int count, input bit more = 1'b0);
    int target[2];
    bit done;
    for (int e = 0; e < 2; e++) begin
      target[e] = (more ? frames_of(e) : first_frame[e]) + count;
    end
    do begin
      @(posedge clk);
      riso_service();
      done = 1'b1;
      for (int e = 0; e < 2; e++) begin
        if (random_eyes[e] && frames_of(e) < target[e]) begin
          done = 1'b0;
        end
      end
    end while (!done);
  endtask

  // Wait until every change has been checked.
  task automatic riso_settle();
    for (int e = 0; e < 2; e++) begin
      while (random_eyes[e] && riso_change_kind[e] != RISO_NONE) begin
        riso_cycles(1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // load budget

  // Estimate the bytes a layer reads in a cold frame: its covered pixels at
  // the pose's texel density, twice for the 8 x 2 line granularity, at most
  // twice its planes, plus its mesh.
  function automatic real riso_layer_bytes(input ref_eye_t cfg, input int layer);
    ref_layer_t lay = cfg.layer[layer];
    int x0 = (lay.x0 < 0) ? 0 : lay.x0;
    int y0 = (lay.y0 < 0) ? 0 : lay.y0;
    int x1 = (lay.x1 > cfg.width) ? cfg.width : lay.x1;
    int y1 = (lay.y1 > cfg.height) ? cfg.height : lay.y1;
    real sx;
    real sy;
    real bpp = (lay.fmt == YUV420) ? 3.0 : 4.0;
    real planes;
    real bytes;
    if (!lay.owner_valid || !lay.enable || x1 <= x0 || y1 <= y0) begin
      return 0.0;
    end
    sx = $sqrt(real'(lay.h[0]) ** 2 + real'(lay.h[3]) ** 2) / 16777216.0;
    sy = $sqrt(real'(lay.h[1]) ** 2 + real'(lay.h[4]) ** 2) / 16777216.0;
    planes = real'(lay.pitch) * lay.height * ((lay.fmt == YUV420) ? 1.5 : 1.0);
    bytes = 2.0 * real'((x1 - x0) * (y1 - y0)) * sx * sy * bpp;
    if (bytes > 2.0 * planes) begin
      bytes = 2.0 * planes;
    end
    if (lay.mesh_mode) begin
      bytes += real'((cfg.width / 16 + 1) * (cfg.height / 16 + 1) * 32);
    end
    return bytes;
  endfunction

  // Filter clocks per row pair of a layer: the quads of the groups it covers.
  function automatic int riso_layer_quads(input ref_eye_t cfg, input int layer);
    ref_layer_t lay = cfg.layer[layer];
    int x0 = (lay.x0 < 0) ? 0 : lay.x0;
    int x1 = (lay.x1 > cfg.width) ? cfg.width : lay.x1;
    int y0 = (lay.y0 < 0) ? 0 : lay.y0;
    int y1 = (lay.y1 > cfg.height) ? cfg.height : lay.y1;
    int groups;
    if (!lay.owner_valid || !lay.enable || x1 <= x0 || y1 <= y0) begin
      return 0;
    end
    groups = (x1 + 5) / 6 - x0 / 6;
    return 3 * groups * ((lay.fmt == YUV420) ? 2 : 1);
  endfunction

  // A scene is within the budgets when, with every fill at the longest read
  // latency and half the frame's scan time to spare, each context's fills in
  // flight (the smaller of its MSHR cap and half its outstanding-read cap)
  // deliver its layers' bytes, the filter's one quad per clock takes both
  // eyes' quads of a row pair within three quarters of two lines, and the
  // lead at the scan start covers one fill.
  function automatic bit riso_sustained(output string text);
    real beat_rate = (2250.0 * 2250.0 * 120 / 2.0) / CLOCK_HZ;
    int active = int'((random_width / 2) / beat_rate) + 1;
    int hblank = (2 * active < 64) ? 64 : 2 * active;
    int line_cycles = active + hblank;
    real frame_cycles = real'(line_cycles) * random_height;
    real need[8];
    int quads = 0;
    bit ok = 1'b1;
    text = "";
    for (int c = 0; c < 8; c++) begin
      need[c] = 0.0;
    end
    for (int e = 0; e < 2; e++) begin
      ref_eye_t cfg;
      if (!random_eyes[e]) begin
        continue;
      end
      cfg = riso_cfg[e][riso_cur[e]];
      for (int l = 0; l < 4; l++) begin
        int ctx = cfg.layer[l].owner_ctx & 7;
        if (!riso_halted[ctx]) begin
          need[ctx] += riso_layer_bytes(cfg, l);
          quads += riso_layer_quads(cfg, l);
        end
      end
    end
    for (int c = 0; c < 8; c++) begin
      if (need[c] > 0.0) begin
        int fills = (riso_out_cap[c] / 2 < RISO_MSHR_CAP) ? riso_out_cap[c] / 2 : RISO_MSHR_CAP;
        real budget = real'(fills * RISO_FILL_BYTES) * frame_cycles / RISO_LATENCY_MAX / 2.0;
        text = {text, $sformatf(" ctx %0d needs %0.0f of %0.0f bytes;", c, need[c], budget)};
        if (need[c] > budget) begin
          ok = 1'b0;
        end
      end
    end
    text = {text, $sformatf(" %0d quads per row pair of %0d;", quads, (3 * line_cycles) / 2)};
    if (4 * quads > 6 * line_cycles) begin
      ok = 1'b0;
    end

    // The scan starts five lines ahead, which must cover a fill at the
    // longest latency and the 300 cycles from a slice's issue to its pixels.
    text = {text, $sformatf(" lead of %0d cycles for %0d", RISO_LEAD_SCAN * line_cycles,
                            RISO_LATENCY_MAX + RISO_FIRST_PIXEL)};
    if (RISO_LEAD_SCAN * line_cycles < RISO_LATENCY_MAX + RISO_FIRST_PIXEL) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // phases

  // Check a context whose surfaces answer DECERR: it halts with code 2 once
  // it has read, and its layers show its fill colour from then on.
  task automatic riso_fault_check(input int ctx, input longint unsigned lo[$],
                                 input longint unsigned hi[$]);
    logic [31:0] status;
    logic [31:0] code;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint unsigned addr;
    bit inside_range = 1'b0;
    int reads = int'(mem.reads_of_user[env.ctx_sid[ctx] & 255]);

    reg_read(env.caddr(ctx, C_STATUS), status);
    reg_read(env.caddr(ctx, C_FAULT_CODE), code);
    reg_read(env.caddr(ctx, C_FAULT_ADDR_LO), addr_lo);
    reg_read(env.caddr(ctx, C_FAULT_ADDR_HI), addr_hi);
    addr = {addr_hi[7:0], addr_lo};
    foreach (lo[i]) begin
      if (addr >= lo[i] && addr <= hi[i]) begin
        inside_range = 1'b1;
      end
    end
    note($sformatf("seed %0d episode %0d ctx %0d after its DECERR surfaces: %0d reads, C_STATUS 0x%0h, code %0d, address 0x%010h",
                   random_seed, random_episode, ctx, reads, status, code[3:0], addr));
    env.checks_done++;
    if (status[CSTAT_HALTED]) begin
      riso_halted[ctx] = 1'b1;
      if (code[3:0] != 4'd2 || !inside_range) begin
        env.check_fail($sformatf("seed %0d episode %0d ctx %0d halted with code %0d at 0x%010h, expected code 2 inside its surfaces",
                                 random_seed, random_episode, ctx, code[3:0], addr));
      end
    end else begin
      if (reads != 0) begin
        env.check_fail($sformatf("seed %0d episode %0d ctx %0d had %0d reads answered DECERR but is not halted (C_STATUS 0x%0h)",
                                 random_seed, random_episode, ctx, reads, status));
      end

      // Remove the error ranges, so a later pose or job does not fault it.
      slr_tb_mem_pkg::err_ranges.delete();
    end
  endtask

  // Commit new poses near a slice start and keep writing H2 of layer 0 of
  // one eye, reading POSE_COMMIT after each write. The slice that takes the
  // commit sees every write before the last read of 1 and none after the
  // first read of 0, so it holds one of two values.
  task automatic riso_pose_phase();
    bit [1:0] mask = random_eyes & 2'(random_range(1, 3));
    int stream_eye;
    int slices = random_height / RANDOM_SLICE_LINES;
    int target_line;
    int base_h2;
    int values[$];
    int first_zero = -1;
    bit [1:0] pending;
    logic [31:0] data;

    if (mask == 2'b00) begin
      mask = random_eyes;
    end
    stream_eye = mask[0] ? 0 : 1;
    for (int e = 0; e < 2; e++) begin
      if (mask[e]) begin
        for (int l = 0; l < random_layers[e]; l++) begin
          if (random_chance(80)) begin
            note($sformatf("eye %0d layer %0d new pose: %s", e, l, random_pose(eye_e'(e), l)));
          end
        end
      end
    end
    apb_flush();

    // aim a few lines before a slice start of the stream eye
    target_line = RANDOM_SLICE_LINES * random_range(1, slices) - RANDOM_LEAD_LINES +
        random_range(-2, 1);
    if (target_line < 0) begin
      target_line = 0;
    end
    begin
      int start_frame = frames_of(stream_eye);
      while (frames_of(stream_eye) == start_frame &&
             (stream_eye == 0 ? sink0.line : sink1.line) < target_line) begin
        riso_cycles(1);
      end
    end
    riso_cycles(random_range(0, random_width));

    env.reg_write(env.gaddr(G_POSE_COMMIT), 32'(mask));
    apb_flush();
    for (int e = 0; e < 2; e++) begin
      if (mask[e]) begin
        riso_change_old[e] = riso_cur[e];
        riso_change_frame[e] = frames_of(e);
        riso_change_kind[e] = RISO_SLICE;
      end
    end
    note($sformatf("pose commit of eyes %02b at line %0d of frame %0d of eye %0d", mask,
                   stream_eye == 0 ? sink0.line : sink1.line, frames_of(stream_eye),
                   stream_eye));

    // write H2 and read POSE_COMMIT until the bit falls
    base_h2 = env.shadow_cfg[stream_eye].layer[0].h[2];
    pending = mask;
    for (int k = 0; k < RISO_STREAM_MAX && pending != 2'b00; k++) begin
      int value = base_h2 + ((k % 7) + 1) * 32'h3000;
      if (pending[stream_eye]) begin
        env.reg_write(env.pose_addr(4 * stream_eye, P_H0 + 12'd8), value);
        values.push_back(value);
      end
      reg_read(env.gaddr(G_POSE_COMMIT), data);
      for (int e = 0; e < 2; e++) begin
        if (pending[e] && !data[e]) begin
          pending[e] = 1'b0;
          if (e == stream_eye) begin
            first_zero = values.size() - 1;
          end
        end
      end
      riso_service();
    end
    env.checks_done++;
    if (pending != 2'b00) begin
      env.check_fail($sformatf("seed %0d episode %0d: POSE_COMMIT still reads %02b after %0d writes",
                               random_seed, random_episode, pending, values.size()));
      first_zero = values.size() - 1;
    end
    note($sformatf("seed %0d episode %0d eye %0d: POSE_COMMIT fell after H2 write %0d of %0d",
                   random_seed, random_episode, stream_eye, first_zero, values.size()));

    // the shadow keeps the last write, the commit one of the last two
    env.shadow_cfg[stream_eye].layer[0].h[2] = values[values.size()-1];
    for (int e = 0; e < 2; e++) begin
      if (mask[e]) begin
        ref_eye_t cfg;
        env.pose_take(e);
        cfg = riso_cfg_now(e);
        if (e == stream_eye) begin
          cfg.layer[0].h[2] = (first_zero == 0) ? base_h2 : values[first_zero-1];
          riso_expect(e, 1, cfg);
          riso_change_new[e].push_back(1);
          cfg.layer[0].h[2] = values[first_zero];
          riso_expect(e, 2, cfg);
          riso_change_new[e].push_back(2);
        end else begin
          riso_expect(e, 1, cfg);
          riso_change_new[e].push_back(1);
        end
      end
    end
  endtask

  // Rebind one layer and request its commit, then write a new pose for it
  // and commit the pose while the binding commit is pending, so both take
  // effect at one frame commit point.
  task automatic riso_bind_phase();
    int eye = random_eyes[0] && (!random_eyes[1] || random_chance(50)) ? 0 : 1;
    int layer = random_range(0, random_layers[eye] - 1);
    ref_layer_t lay = env.shadow_cfg[eye].layer[layer];
    int ctx = lay.owner_ctx;
    longint unsigned base = lay.base;
    bit protect = (env.ctx_prot[ctx][1] == 1'b0) && random_chance(50);
    bit enable = random_chance(85);
    int unsigned border = random_next();
    string pose;
    logic [31:0] status;
    ref_eye_t cfg;

    // leave the layers of a halted context alone
    if (riso_halted[ctx]) begin
      note($sformatf("seed %0d episode %0d: no rebind, layer %0d of eye %0d belongs to halted ctx %0d",
                     random_seed, random_episode, layer, eye, ctx));
      return;
    end

    if (lay.fmt != YUV420 && random_chance(50)) begin
      base = random_surface(24 + 4 * eye + layer);
      random_fill_rgb(tex_fmt_e'(lay.fmt), base, lay.pitch, lay.width, lay.height,
                      random_chance(50));
    end
    layer_bind(ctx, .eye(eye_e'(eye)), .layer(layer), .fmt(tex_fmt_e'(lay.fmt)), .base(base),
               .pitch(lay.pitch), .w(lay.width), .h(lay.height), .mesh(lay.mesh_base),
               .warp(lay.mesh_mode ? MESH : HOMOGRAPHY), .chroma(lay.chroma_base),
               .border(border), .protect(protect), .enable(enable), .commit(1'b1));
    apb_flush();
    riso_change_old[eye] = riso_cur[eye];
    riso_change_frame[eye] = frames_of(eye);
    pose = random_pose(eye_e'(eye), layer);
    env.reg_write(env.gaddr(G_POSE_COMMIT), 32'h1 << eye);
    env.pose_take(eye);
    reg_read(env.gaddr(G_STATUS), status);
    note($sformatf("seed %0d episode %0d eye %0d layer %0d rebound by ctx %0d: base 0x%010h, border 0x%08h, %s%s, pose %s; STATUS 0x%0h at the pose commit",
                   random_seed, random_episode, eye, layer, ctx, base, border,
                   enable ? "enabled" : "disabled", protect ? ", protected" : "", pose, status));
    cfg = riso_cfg_now(eye);
    riso_expect(eye, 3, cfg);
    riso_change_new[eye].push_back(3);

    // A binding commit taken before the pose request leaves the pose to a
    // slice start, so those frames are not compared.
    riso_change_kind[eye] = status[1+eye] ? RISO_FRAME : RISO_LOOSE;
  endtask

  task automatic riso_writeback(input longint unsigned dst, input bit secure);
    eye_e eye = random_eyes[0] && (!random_eyes[1] || random_chance(50)) ? LEFT : RIGHT;
    scale_e scale = scale_e'(random_range(0, 3));
    tex_fmt_e fmt = random_chance(50) ? RGBA8 : RGB10A2;
    int width = random_width >> scale;
    int height = random_height >> scale;
    int pitch = ((4 * width + 63) / 64) * 64 + 64 * random_range(0, 1);
    ref_eye_t cfg = riso_cfg[eye][riso_cur[eye]];
    string what = $sformatf("seed %0d episode %0d %s writeback of eye %0d at 1/%0d in %s",
                            random_seed, random_episode, secure ? "secure" : "non-secure", eye,
                            1 << scale, fmt.name());
    logic [31:0] cons;
    logic [31:0] status;
    bit done = 1'b0;

    note($sformatf("%s to 0x%010h, pitch %0d", what, dst, pitch));
    wb_submit(RISO_WB_CTX, eye, scale, fmt, dst, pitch, 16'h900 + random_episode);

    // A non-secure job must not read a protected layer.
    if (!secure) begin
      for (int l = 0; l < 4; l++) begin
        if (cfg.layer[l].owner_valid && cfg.layer[l].protect) begin
          foreach (env.rd_ranges[i]) begin
            if (env.rd_ranges[i].lo == cfg.layer[l].base ||
                (cfg.layer[l].fmt == YUV420 && env.rd_ranges[i].lo == cfg.layer[l].chroma_base))
                begin
              env.rd_ranges[i].owners &= ~(8'h1 << RISO_WB_CTX);
            end
          end
        end
      end
    end

    for (int poll = 0; poll < RANDOM_WB_POLLS && !done; poll++) begin
      reg_read(env.caddr(RISO_WB_CTX, C_RING_CONS), cons);
      reg_read(env.caddr(RISO_WB_CTX, C_STATUS), status);
      if (cons[15:0] == 16'd1) begin
        done = 1'b1;
      end else if (status[CSTAT_HALTED]) begin
        break;
      end else begin
        riso_cycles(300);
      end
    end
    if (!done) begin
      env.check_fail($sformatf("%s did not complete (C_STATUS 0x%0h)", what, status));
      return;
    end
    wb_check_done(RISO_WB_CTX, 1, width, height, what);
    void'(env.check_wb_image(what, cfg, scale, fmt, RISO_WB_CTX, dst, pitch, WB_GUARD));
  endtask

  // ---------------------------------------------------------------------------
  // episode

  task automatic riso_run_episode();
    int contexts;
    bit sbs;
    bit wb;
    bit wb_secure;
    int fault_ctx = -1;
    longint unsigned fault_lo[$];
    longint unsigned fault_hi[$];
    int reads_start;
    string budget;
    bit sustained;
    int fill_total = 0;
    longint unsigned start_cycle = cycle;

    // fresh block, memory pattern and scoreboards
    mem.seed = random_next() | 1;
    block_reset(4, 1'b1);
    env.rd_ranges.delete();
    env.wr_ranges.delete();
    env.wb_images.delete();
    slr_tb_mem_pkg::err_ranges.delete();
    slr_tb_mem_pkg::release_holds();
    mem.set_latency(150, 400);
    mem.set_backpressure(random_range(0, 20), random_range(0, 20), random_range(0, 20),
                         random_range(0, 20), random_range(0, 20));
    random_fill_list = '{"", ""};
    for (int c = 0; c < 8; c++) begin
      riso_halted[c] = 1'b0;
      riso_out_cap[c] = 32;
    end
    for (int e = 0; e < 2; e++) begin
      riso_frame_fill[e].delete();
      riso_change_new[e].delete();
      riso_change_kind[e] = RISO_NONE;
      riso_cur[e] = 0;
    end
    reads_start = int'(env.reads_seen);

    // panel, layout, colours and display security
    random_width = 16 * random_range(2, 6);
    random_height = 16 * random_range(2, 5);
    sbs = random_chance(30);
    random_eyes = (sbs || random_chance(70)) ? 2'b11 : (random_chance(50) ? 2'b01 : 2'b10);
    env.underrun_color = random_color();
    panel_setup(random_width, random_height, sbs);
    env.bg_color(LEFT, random_color());
    env.bg_color(RIGHT, random_color());
    env.yuv_setup(RANDOM_BT709, 64, 512, random_chance(50), random_chance(50));
    env.set_disp_secure(random_chance(40));
    note($sformatf("seed %0d episode %0d: panel %0dx%0d, %s, eyes %02b, underrun colour 0x%08h, display %s",
                   random_seed, random_episode, random_width, random_height,
                   sbs ? "side-by-side" : "two panels", random_eyes, env.underrun_color,
                   env.disp_secure ? "secure" : "non-secure"));

    // real-time contexts, some secure, and the writeback context
    contexts = random_range(1, 3);
    for (int c = 0; c < contexts; c++) begin
      riso_out_cap[c] = random_range(32, 64);
      ctx_open(c, .ways(RANDOM_WAYS[random_range(0, 7)]), .sid(8'(8'h20 + 8 * c + random_episode)),
               .prot(random_chance(40) ? SECURE : NONSECURE), .out_cap(riso_out_cap[c]),
               .fill(random_next()));
    end
    wb = random_chance(60);
    wb_secure = random_chance(40);
    if (wb) begin
      wb_job_ctx(RISO_WB_CTX, 8'(8'h70 + random_episode), wb_secure ? SECURE : NONSECURE);
    end

    // layers of the shown eyes, protected at random when the owner is secure
    random_protect_pct = 50;
    for (int e = 0; e < 2; e++) begin
      if (!random_eyes[e]) begin
        continue;
      end
      random_layers[e] = random_range(1, 4);
      for (int l = 0; l < random_layers[e]; l++) begin
        random_layer(eye_e'(e), l, contexts);
      end
      random_sharpen(eye_e'(e));
    end
    random_protect_pct = 0;
    for (int c = 0; c < contexts; c++) begin
      for (int e = 0; e < 2; e++) begin
        if (random_eyes[e]) begin
          env.bind_commit(c, eye_e'(e));
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (random_eyes[e]) begin
        env.pose_commit(eye_e'(e));
      end
    end

    // every surface of one context answers DECERR
    if (random_chance(40)) begin
      int owners[$];
      for (int e = 0; e < 2; e++) begin
        for (int l = 0; l < 4; l++) begin
          if (random_eyes[e] && env.shadow_cfg[e].layer[l].owner_valid) begin
            owners.push_back(env.shadow_cfg[e].layer[l].owner_ctx);
          end
        end
      end
      fault_ctx = owners[random_range(0, owners.size() - 1)];
      foreach (env.rd_ranges[i]) begin
        if (env.rd_ranges[i].owners == (8'h1 << fault_ctx)) begin
          slr_tb_mem_pkg::add_err_range(env.rd_ranges[i].lo, env.rd_ranges[i].hi, RISO_DECERR);
          fault_lo.push_back(env.rd_ranges[i].lo);
          fault_hi.push_back(env.rd_ranges[i].hi);
        end
      end
      note($sformatf("seed %0d episode %0d: %0d surfaces of ctx %0d answer DECERR", random_seed,
                     random_episode, fault_lo.size(), fault_ctx));
    end
    for (int e = 0; e < 2; e++) begin
      if (random_eyes[e]) begin
        riso_expect(e, 0, riso_cfg_now(e));
      end
    end

    // start both outputs from a cold cache
    sink_timing_hz(120);
    apb_flush();
    engine_start(random_eyes);
    for (int e = 0; e < 2; e++) begin
      riso_next[e] = first_frame[e];
      riso_skip_until[e] = first_frame[e] + ((fault_ctx >= 0) ? 2 : 0);
      riso_hold_from[e] = (fault_ctx >= 0) ? first_frame[e] + 2 : 1 << 30;
    end

    // The halt lands in the cold frame, because every layer reads there, so
    // the frames from the third on show the fill colour.
    riso_until_frames(2);
    if (fault_ctx >= 0) begin
      riso_fault_check(fault_ctx, fault_lo, fault_hi);
      for (int e = 0; e < 2; e++) begin
        if (random_eyes[e]) begin
          riso_expect(e, 0, riso_cfg_now(e));
          riso_hold_from[e] = 1 << 30;
        end
      end
    end
    riso_until_frames(1, 1'b1);

    // mid-run pose commit with H2 writes up to the slice start
    riso_pose_phase();
    riso_settle();

    // mid-run binding commit with its pose
    if (random_chance(75)) begin
      riso_bind_phase();
      riso_settle();
    end
    riso_until_frames(1, 1'b1);

    if (wb) begin
      riso_writeback(WB_IMAGES + 64'(random_episode) * 64'h10_0000, wb_secure);
    end
    riso_until_frames(1, 1'b1);
    riso_cycles(4);

    // the read monitor followed this episode's reads
    env.checks_done++;
    if (int'(env.reads_seen) == reads_start) begin
      env.check_fail($sformatf("seed %0d episode %0d: the read monitor saw no read", random_seed,
                               random_episode));
    end

    // every frame sent was checked
    for (int e = 0; e < 2; e++) begin
      if (random_eyes[e] && riso_next[e] < frames_of(e) - 1) begin
        env.check_fail($sformatf("seed %0d episode %0d eye %0d: frames %0d to %0d were not checked",
                                 random_seed, random_episode, e, riso_next[e], frames_of(e) - 1));
      end
    end

    // underrun beats per frame against the budgets
    sustained = riso_sustained(budget);
    for (int e = 0; e < 2; e++) begin
      foreach (riso_frame_fill[e][i]) begin
        fill_total += riso_frame_fill[e][i];
      end
      if (random_eyes[e]) begin
        note($sformatf("seed %0d episode %0d eye %0d: underrun beats per frame%s", random_seed,
                       random_episode, e, random_fill_list[e]));
      end
    end
    note($sformatf("seed %0d episode %0d: load %s the budgets:%s", random_seed, random_episode,
                   sustained ? "within" : "above", budget));
    env.checks_done++;
    if (sustained) begin
      riso_sustained_episodes++;
      riso_sustained_fill += fill_total;
      if (fill_total != 0) begin
        env.check_fail($sformatf("seed %0d episode %0d: %0d underrun beats at a load within the budgets",
                                 random_seed, random_episode, fill_total));
      end
    end else begin
      riso_over_budget_fill += fill_total;
    end
    note($sformatf("seed %0d episode %0d took %0d cycles", random_seed, random_episode,
                   cycle - start_cycle));
  endtask

  task automatic test_random_iso();
    int episodes = 4;
    if (!$value$plusargs("SEED=%d", random_seed)) begin
      random_seed = 1;
    end
    void'($value$plusargs("EPISODES=%d", episodes));
    if (!$test$plusargs("WATCHDOG=")) begin
      watchdog_cycles = 10_000_000;
    end
    random_state = 32'(random_seed) * 32'h2545_F491 + 32'h9E37_79B9;
    $display("random isolation seed %0d, %0d episodes", random_seed, episodes);

    for (random_episode = 0; random_episode < episodes; random_episode++) begin
      riso_run_episode();
    end

    note($sformatf("seed %0d: %0d frames compared, %0d differ from the model, %0d not compared, %0d episodes within the budgets with %0d underrun beats, %0d beats above them",
                   random_seed, random_frames_checked, random_frames_failed, riso_frames_skipped,
                   riso_sustained_episodes, riso_sustained_fill, riso_over_budget_fill));
    note($sformatf("seed %0d: %0d protected pixel words checked at the write port",
                   random_seed, env.protected_writes_checked));
    if (random_frames_checked == 0) begin
      env.check_fail($sformatf("seed %0d compared no frame", random_seed));
    end
  endtask

  // ---------------------------------------------------------------------------
  // held writeback captures

  localparam bit [7:0] HELD_SID[3] = '{8'h82, 8'h83, 8'h84};
  localparam int HELD_WATCHDOG_US = 20;
  localparam int HELD_WAIT = 60_000;

  // Jobs of ctx 2 and 3 on eye 0 hold the eye's two capture banks, because
  // their write responses are withheld. A job of ctx 4 that starts after
  // another pose commit can share neither capture, so it must not start until
  // a held job stops. The job watchdog of ctx 2 stops it, and the job of
  // ctx 4 then renders the scene of its own start.
  task automatic test_wb_capture_held();
    hmat_t h;
    ref_eye_t cfg_b;
    ref_eye_t cfg_c;
    bit started;
    bit done;
    longint unsigned dst[8];
    logic [31:0] data;
    longint halt_cycle = -1;
    int r4;
    int fill_start;
    watchdog_cycles = 2_000_000;

    wb_display_setup(64, 64, 1'b0);
    for (int c = 2; c < 5; c++) begin
      dst[c] = WB_IMAGES + 64'(c) * 64'h10_0000;
      wb_job_ctx(c, HELD_SID[c-2], NONSECURE);
    end
    slr_tb_mem_pkg::add_hold_range(dst[2], dst[2] + 40'h10_0000 - 1);
    slr_tb_mem_pkg::add_hold_range(dst[3], dst[3] + 40'h10_0000 - 1);
    run_frames(1);

    note("first capture, write responses held");
    wb_submit(2, LEFT, FULL, RGBA8, dst[2], 256, 16'h62);
    wb_wait_start(2, "job of ctx 2", started);
    if (!started) return;

    note("second capture after a pose commit, write responses held");
    make_homography(h, 14.0, 1.0, 32.0, 32.0, 60.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    run_frames(1);
    cfg_b = env.active_cfg[0];
    wb_submit(3, LEFT, FULL, RGBA8, dst[3], 256, 16'h63);
    wb_wait_start(3, "job of ctx 3", started);
    if (!started) return;

    note("third job after another pose commit");
    make_homography(h, -10.0, 1.2, 32.0, 32.0, 60.0, 48.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    run_frames(1);
    cfg_c = env.active_cfg[0];
    wb_submit(4, LEFT, QUARTER, RGBA8, dst[4], 64, 16'h64);
    r4 = wb_job_range[4];
    apb_flush();
    fill_start = underrun_beats_of(0);
    wait_cycles(HELD_WAIT);

    // the third job waits while both captures are held
    env.checks_done++;
    note($sformatf("after %0d cycles: ctx 2 %0d bursts with %0d responses, ctx 3 %0d with %0d, ctx 4 %0d bursts, first read of ctx 4 at %0d, %0d underrun beats on output 0",
                   HELD_WAIT, wb_aws[wb_job_range[2]], wb_bs[wb_job_range[2]],
                   wb_aws[wb_job_range[3]], wb_bs[wb_job_range[3]], wb_aws[r4],
                   wb_first_read.exists(HELD_SID[2]) ? wb_first_read[HELD_SID[2]] : -1,
                   underrun_beats_of(0) - fill_start));
    if (wb_aws[r4] != 0 || wb_first_read.exists(HELD_SID[2])) begin
      env.check_fail("the job of ctx 4 started while both capture banks of eye 0 were held");
    end
    for (int c = 2; c < 4; c++) begin
      reg_read(env.caddr(c, C_RING_CONS), data);
      if (data[15:0] != 16'd0) begin
        env.check_fail($sformatf("the held job of ctx %0d completed", c));
      end
    end

    // stop the first held job with its job watchdog
    wb_expect_fault[2] = 1'b1;
    env.reg_write(env.caddr(2, C_WATCHDOG), HELD_WATCHDOG_US);
    apb_flush();
    for (int poll = 0; poll < 400 && halt_cycle < 0; poll++) begin
      reg_read(env.caddr(2, C_STATUS), data);
      if (data[CSTAT_HALTED]) begin
        halt_cycle = longint'(cycle);
      end else begin
        wait_cycles(200);
      end
    end
    env.checks_done++;
    if (halt_cycle < 0) begin
      env.check_fail("the job watchdog did not halt ctx 2");
      slr_tb_mem_pkg::release_holds();
      return;
    end
    reg_read(env.caddr(2, C_FAULT_CODE), data);
    note($sformatf("ctx 2 halted by its job watchdog at cycle %0d, code %0d", halt_cycle,
                   data[3:0]));
    if (data[3:0] != 4'd7) begin
      env.check_fail($sformatf("ctx 2 halted with fault code %0d, expected 7", data[3:0]));
    end

    // the third job now starts and renders its own scene
    wb_wait(4, 1, 800, done);
    env.checks_done++;
    if (!done) begin
      env.check_fail("the job of ctx 4 did not complete after the capture of ctx 2 stopped");
    end else begin
      wb_check_done(4, 1, 16, 16, "job of ctx 4");
      void'(env.check_wb_image("job of ctx 4", cfg_c, QUARTER, RGBA8, 4, dst[4], 64, WB_GUARD));
    end
    reg_read(env.caddr(3, C_RING_CONS), data);
    if (data[15:0] != 16'd0) begin
      env.check_fail("the held job of ctx 3 completed before its responses were released");
    end

    // release the responses: the job of ctx 3 completes, the stopped one does not
    slr_tb_mem_pkg::release_holds();
    wb_wait(3, 1, 800, done);
    env.checks_done++;
    if (!done) begin
      env.check_fail("the job of ctx 3 did not complete after its responses were released");
    end else begin
      wb_check_done(3, 1, 64, 64, "job of ctx 3");
      void'(env.check_wb_image("job of ctx 3", cfg_b, FULL, RGBA8, 3, dst[3], 256, WB_GUARD));
    end
    reg_read(env.caddr(2, C_RING_CONS), data);
    if (data[15:0] != 16'd0) begin
      env.check_fail("the stopped job of ctx 2 advanced its ring");
    end
    note($sformatf("%0d underrun beats on output 0 since the third job was queued",
                   underrun_beats_of(0) - fill_start));

    run_frames(2);
    check_frame(.eye(LEFT), .tol_lsb(TOL));
  endtask

  task automatic run_random_iso_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_random_iso": test_random_iso();
      "top_wb_capture_held": test_wb_capture_held();
      default: found = 1'b0;
    endcase
  endtask
