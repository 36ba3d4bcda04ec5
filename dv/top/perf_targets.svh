// Display target runs

  // ---------------------------------------------------------------------------
  // surfaces and streams

  localparam longint unsigned EYE_TEX0 = 40'h80_0000_0000;
  localparam longint unsigned EYE_TEX1 = 40'h80_1000_0000;
  localparam longint unsigned QUAD_TEX0 = 40'h80_2000_0000;
  localparam longint unsigned QUAD_TEX1 = 40'h80_2100_0000;
  localparam longint unsigned BASE_TEX = 40'h81_0000_0000;
  localparam longint unsigned ERR_TEX = 40'h84_0000_0000;
  localparam longint unsigned THRASH_TEX = 40'h86_0000_0000;
  localparam longint unsigned RING_AREA = 40'h88_0000_0000;
  localparam longint unsigned WB_AREA = 40'h90_0000_0000;
  localparam int EYE_TEX_SIZE = 2176;
  localparam int EYE_TEX_PITCH = 4 * EYE_TEX_SIZE;
  localparam real LIGHT_MAG = 1.3;
  localparam real REFERENCE_EYE_DENSITY = 1.3;
  localparam real REFERENCE_QUAD_DENSITY = 1.0;
  localparam int REFERENCE_EYE_SIZE = 2880;
  localparam int PANEL_SIZE = 2160;
  localparam real PANEL_HZ = 120.0;
  localparam int LINE_CYCLES_120HZ = 1667;
  localparam int BE_FIRST = 4;
  localparam int BE_COUNT = 3;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real MOVE_TOLERANCE = 0.05;

  function automatic longint unsigned eye_tex(input int eye);
    return eye == 0 ? EYE_TEX0 : EYE_TEX1;
  endfunction

  function automatic longint unsigned quad_tex(input int eye);
    return eye == 0 ? QUAD_TEX0 : QUAD_TEX1;
  endfunction

  function automatic longint unsigned wb_dst(input int ctx, input int eye);
    return WB_AREA + longint'(ctx) * 40'h0400_0000 + longint'(eye) * 40'h0200_0000;
  endfunction

  function automatic int be_weight(input int index);
    return 1 << index;
  endfunction

  function automatic bit [7:0] be_sid(input int index);
    return 8'h54 + 8'(index);
  endfunction

  // ---------------------------------------------------------------------------
  // read bytes by stream ID at the address channel

  bit              sid_count_on = 1'b0;
  longint unsigned ar_bytes_of_sid[256];

  always @(posedge clk) begin
    if (rst_n && sid_count_on && arvalid && arready) begin
      ar_bytes_of_sid[aruser] += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
    end
  end

  function automatic longint unsigned ar_bytes_all();
    longint unsigned total = 0;
    foreach (ar_bytes_of_sid[s]) begin
      total += ar_bytes_of_sid[s];
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // lead of the engine over each sink

  bit  lead_on = 1'b0;
  int  lead_frame[2] = '{-1, -1};
  int  lead_row_lo[2] = '{0, 0};
  int  lead_row_hi[2] = '{0, 0};
  real lead_min[2] = '{1.0e9, 1.0e9};
  int  lead_samples[2] = '{0, 0};

  // The lead of row y is its line number less the sink's scan position, in
  // lines, taken when the row's first pixel enters the line FIFO. Rows are
  // numbered across frames so a row of the next frame counts ahead.
  function automatic void lead_sample(input int eye, input int y);
    int height = env.active_cfg[eye].height;
    int frame_now = (eye == 0) ? sink0.frames_started : sink1.frames_started;
    int line_now = (eye == 0) ? sink0.line : sink1.line;
    int beat_now = (eye == 0) ? sink0.beat : sink1.beat;
    int row;
    real lead;
    if (y == 0) begin
      lead_frame[eye]++;
    end
    row = lead_frame[eye] * height + y;
    lead = real'(row) - (real'(frame_now * height + line_now) +
                         real'(beat_now) / real'(env.active_cfg[eye].width / 2));
    if (row >= lead_row_lo[eye] && row < lead_row_hi[eye]) begin
      lead_samples[eye]++;
      if (lead < lead_min[eye]) begin
        lead_min[eye] = lead;
      end
    end
  endfunction

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_lead_probe
    always @(posedge clk) begin
      if (rst_n && lead_on && u_dut.rows_valid[e] && u_dut.rows_ready[e] &&
          u_dut.rows[e].x == '0 && u_dut.rows[e].row_valid[1]) begin
        lead_sample(e, int'(u_dut.rows[e].y));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // limiter counters of the target runs

  typedef enum int {
    LOOK_DISPLAY,
    LOOK_WRITEBACK,
    LOOK_PARKED,
    LOOK_EMPTY,
    LOOK_RETRY_FULL,
    LOOK_BEHIND,
    LOOK_OUTPUT,
    LOOK_QUEUE,
    LOOK_NO_WAY,
    LOOK_MSHR_CAP,
    LOOK_MSHR_FULL,
    LOOK_OTHER,
    LOOK_KINDS
  } look_e;

  localparam int REGION_FRAME = 0;
  localparam int REGION_QUAD = 1;
  localparam int REGIONS = 2;
  localparam int CLASS_DISPLAY = 0;
  localparam int CLASS_WRITEBACK = 1;
  localparam int LATENCY_BINS = 4096;
  localparam int READ_NONE = READ_KINDS;

  // rows of the measured frame, and of the quad inside them
  bit  limiter_on = 1'b0;
  int  limiter_frame = 1;
  int  limiter_row_lo = 0;
  int  limiter_row_hi = 0;
  int  limiter_quad_lo = 0;
  int  limiter_quad_hi = 0;
  int  in_frame[2] = '{-1, -1};
  int  in_row[2] = '{0, 0};
  int  in_last_y[2] = '{32'h7FFF_FFFF, 32'h7FFF_FFFF};

  longint unsigned region_cycles[REGIONS];
  longint unsigned look_cnt[REGIONS][LOOK_KINDS];
  longint unsigned look_be_stalls[REGIONS];
  longint unsigned mshr_reads[REGIONS][READ_KINDS + 1];
  longint unsigned head_reads[REGIONS][NUM_CTX][READ_KINDS];
  longint unsigned slots_in[REGIONS][2];
  longint unsigned be_slots_in[REGIONS][NUM_CTX];
  longint unsigned be_look[REGIONS][NUM_CTX][3];
  longint unsigned be_retry_sum[REGIONS][NUM_CTX];
  longint unsigned quads_out[REGIONS];
  longint unsigned out_stalled[REGIONS];
  longint unsigned heads_waiting[REGIONS][NUM_EYES];
  longint unsigned mshr_class_sum[REGIONS][2];
  int              mshr_class_max[REGIONS][2];
  int              mshr_total_max[REGIONS];
  longint unsigned mshr_ctx_sum[REGIONS][NUM_CTX];
  int              mshr_ctx_max[REGIONS][NUM_CTX];
  longint unsigned bursts_sum[REGIONS];
  int              bursts_max[REGIONS];
  int              bursts_now = 0;
  longint unsigned fill_hist[REGIONS][2][LATENCY_BINS];
  longint unsigned burst_hist[REGIONS][LATENCY_BINS];

  // open fills by line and open bursts by ID, with the regions they began in
  longint unsigned fill_start[int];
  bit [1:0]        fill_region[int];
  bit              fill_rt[int];
  longint unsigned burst_start[16][$];
  bit [1:0]        burst_region[16][$];

  function automatic void limiter_clear();
    foreach (region_cycles[r]) region_cycles[r] = 0;
    foreach (look_cnt[r, k]) look_cnt[r][k] = 0;
    foreach (look_be_stalls[r]) look_be_stalls[r] = 0;
    foreach (mshr_reads[r, k]) mshr_reads[r][k] = 0;
    foreach (head_reads[r, c, k]) head_reads[r][c][k] = 0;
    foreach (slots_in[r, k]) slots_in[r][k] = 0;
    foreach (quads_out[r]) quads_out[r] = 0;
    foreach (out_stalled[r]) out_stalled[r] = 0;
    foreach (heads_waiting[r, e]) heads_waiting[r][e] = 0;
    foreach (mshr_class_sum[r, k]) mshr_class_sum[r][k] = 0;
    foreach (mshr_class_max[r, k]) mshr_class_max[r][k] = 0;
    foreach (mshr_total_max[r]) mshr_total_max[r] = 0;
    foreach (mshr_ctx_sum[r, c]) mshr_ctx_sum[r][c] = 0;
    foreach (mshr_ctx_max[r, c]) mshr_ctx_max[r][c] = 0;
    foreach (bursts_sum[r]) bursts_sum[r] = 0;
    foreach (bursts_max[r]) bursts_max[r] = 0;
    foreach (fill_hist[r, k, b]) fill_hist[r][k][b] = 0;
    foreach (burst_hist[r, b]) burst_hist[r][b] = 0;
    fill_start.delete();
    fill_region.delete();
    fill_rt.delete();
    foreach (burst_start[i]) burst_start[i].delete();
    foreach (burst_region[i]) burst_region[i].delete();
    bursts_now = 0;
    in_frame = '{-1, -1};
    in_last_y = '{32'h7FFF_FFFF, 32'h7FFF_FFFF};
    budget_clear();
  endfunction

  // Sort each cycle of the compare stage by the first reason its pass does
  // not finish. A full reorder queue counts as output when the cache output
  // is held by the filter in that cycle, else as a queue waiting on fills.
  function automatic look_e look_kind();
    if (probe_look_valid && probe_look_finish) return probe_look_be ? LOOK_WRITEBACK
        : LOOK_DISPLAY;
    if (probe_look_valid && probe_look_park) return LOOK_PARKED;
    if (!probe_look_valid) return (probe_pass_waiting && probe_retry_full) ? LOOK_RETRY_FULL
        : LOOK_EMPTY;
    if (probe_look_behind) return LOOK_BEHIND;
    if (!probe_look_go) return (probe_out_valid && !probe_out_ready) ? LOOK_OUTPUT : LOOK_QUEUE;
    if (probe_look_no_way) return LOOK_NO_WAY;
    if (probe_look_misses > probe_look_room) return LOOK_MSHR_CAP;
    if (probe_look_misses > probe_look_offers) return LOOK_MSHR_FULL;
    return LOOK_OTHER;
  endfunction

  function automatic int latency_bin(input longint unsigned cycles);
    return (cycles >= LATENCY_BINS) ? LATENCY_BINS - 1 : int'(cycles);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_start.delete();
      fill_region.delete();
      fill_rt.delete();
      foreach (burst_start[i]) burst_start[i].delete();
      foreach (burst_region[i]) burst_region[i].delete();
      bursts_now = 0;
    end else if (limiter_on) begin
      bit [1:0] regions;
      look_e kind;
      int display_mshrs;
      int eye;
      int key;
      longint unsigned start;
      bit [1:0] started_in;

      // follow the rows of display slots into the cache
      if (probe_in_valid && probe_in_ready && !probe_in_be) begin
        eye = int'(probe_in_eye);
        if (probe_in_y < in_last_y[eye]) begin
          in_frame[eye]++;
        end
        in_last_y[eye] = probe_in_y;
        in_row[eye] = probe_in_y;
      end
      regions = '0;
      for (int e = 0; e < 2; e++) begin
        if (in_frame[e] == limiter_frame && in_row[e] >= limiter_row_lo &&
            in_row[e] < limiter_row_hi) begin
          regions[REGION_FRAME] = 1'b1;
          if (in_row[e] >= limiter_quad_lo && in_row[e] < limiter_quad_hi) begin
            regions[REGION_QUAD] = 1'b1;
          end
        end
      end

      // open and close fills and bursts
      for (int b = 0; b < TC_BANKS; b++) begin
        if (probe_alloc[b]) begin
          key = (b << PROBE_LINE_W) | int'(probe_alloc_line[b]);
          fill_start[key] = cycle;
          fill_region[key] = regions;
          fill_rt[key] = probe_alloc_rt[b];
        end
      end
      if (probe_done_valid) begin
        key = (int'(probe_done_bank) << PROBE_LINE_W) | int'(probe_done_line);
        if (fill_start.exists(key)) begin
          for (int r = 0; r < REGIONS; r++) begin
            if (fill_region[key][r]) begin
              fill_hist[r][fill_rt[key] ? CLASS_DISPLAY : CLASS_WRITEBACK]
                  [latency_bin(cycle - fill_start[key])]++;
            end
          end
          fill_start.delete(key);
        end
      end
      if (arvalid && arready) begin
        burst_start[arid].push_back(cycle);
        burst_region[arid].push_back(regions);
        bursts_now++;
      end
      if (rvalid && rready && rlast && burst_start[rid].size() != 0) begin
        start = burst_start[rid].pop_front();
        started_in = burst_region[rid].pop_front();
        for (int r = 0; r < REGIONS; r++) begin
          if (started_in[r]) begin
            burst_hist[r][latency_bin(cycle - start)]++;
          end
        end
        bursts_now--;
      end

      part_step(regions);

      // count the cycle in each region it belongs to
      kind = look_kind();
      display_mshrs = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        display_mshrs += int'(probe_mshr_count[c]);
      end
      display_mshrs -= int'(probe_mshr_be_count);
      for (int r = 0; r < REGIONS; r++) begin
        if (!regions[r]) continue;
        region_cycles[r]++;
        look_cnt[r][kind]++;
        if (probe_look_valid && probe_look_be && kind >= LOOK_BEHIND) begin
          look_be_stalls[r]++;
        end
        if (kind == LOOK_MSHR_CAP || kind == LOOK_MSHR_FULL) begin
          mshr_reads[r][probe_rd_queued[probe_look_ctx] ? int'(read_kind(probe_look_ctx))
              : READ_NONE]++;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (probe_rd_queued[c]) begin
            head_reads[r][c][read_kind(c)]++;
          end
          mshr_ctx_sum[r][c] += probe_mshr_count[c];
          if (int'(probe_mshr_count[c]) > mshr_ctx_max[r][c]) begin
            mshr_ctx_max[r][c] = int'(probe_mshr_count[c]);
          end
        end
        mshr_class_sum[r][CLASS_DISPLAY] += display_mshrs;
        mshr_class_sum[r][CLASS_WRITEBACK] += probe_mshr_be_count;
        if (display_mshrs > mshr_class_max[r][CLASS_DISPLAY]) begin
          mshr_class_max[r][CLASS_DISPLAY] = display_mshrs;
        end
        if (int'(probe_mshr_be_count) > mshr_class_max[r][CLASS_WRITEBACK]) begin
          mshr_class_max[r][CLASS_WRITEBACK] = int'(probe_mshr_be_count);
        end
        if (display_mshrs + int'(probe_mshr_be_count) > mshr_total_max[r]) begin
          mshr_total_max[r] = display_mshrs + int'(probe_mshr_be_count);
        end
        bursts_sum[r] += bursts_now;
        if (bursts_now > bursts_max[r]) begin
          bursts_max[r] = bursts_now;
        end
        if (probe_in_valid && probe_in_ready) begin
          slots_in[r][probe_in_be ? CLASS_WRITEBACK : CLASS_DISPLAY]++;
          if (probe_in_be) begin
            be_slots_in[r][int'(u_dut.pdiv_out.slot.ctx)]++;
          end
        end

        // count the passes of each best-effort context at the compare stage
        if (probe_look_valid && probe_look_be) begin
          be_look[r][probe_look_ctx][0]++;
          if (probe_look_finish) be_look[r][probe_look_ctx][1]++;
          if (probe_look_park) be_look[r][probe_look_ctx][2]++;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          be_retry_sum[r][c] += u_dut.u_tcache.retry_count_r[c];
        end
        if (probe_out_valid && probe_out_ready) begin
          quads_out[r]++;
        end
        if (probe_out_valid && !probe_out_ready) begin
          out_stalled[r]++;
        end
        for (int e = 0; e < NUM_EYES; e++) begin
          if (probe_head_valid[e] && !probe_head_ready[e]) begin
            heads_waiting[r][e]++;
          end
        end
      end
    end
  end

  // Histograms: 0 display fills, 1 writeback fills, 2 read bursts.
  function automatic longint unsigned latency_count(input int r, input int which, input int b);
    return (which == 2) ? burst_hist[r][b] : fill_hist[r][which][b];
  endfunction

  function automatic string latency_text(input int r, input int which);
    longint unsigned count = 0;
    longint unsigned sum = 0;
    longint unsigned seen = 0;
    int p99 = 0;
    for (int b = 0; b < LATENCY_BINS; b++) begin
      count += latency_count(r, which, b);
      sum += latency_count(r, which, b) * b;
    end
    for (int b = 0; b < LATENCY_BINS && count != 0; b++) begin
      seen += latency_count(r, which, b);
      if (real'(seen) >= 0.99 * real'(count)) begin
        p99 = b;
        break;
      end
    end
    return $sformatf("mean %0.1f, 99th percentile %0d cycles over %0d",
                     (count == 0) ? 0.0 : real'(sum) / real'(count), p99, count);
  endfunction

  function automatic void limiter_report(input int r, input int ctxs[5]);
    string where = (r == REGION_QUAD) ? "quad rows" : "measured rows";
    real cycles = (region_cycles[r] == 0) ? 1.0 : real'(region_cycles[r]);
    int rows;
    $display("target 1 %s: %0d cycles with display slots of rows %0d to %0d of frame %0d entering the cache",
             where, region_cycles[r], (r == REGION_QUAD) ? limiter_quad_lo : limiter_row_lo,
             ((r == REGION_QUAD) ? limiter_quad_hi : limiter_row_hi) - 1, limiter_frame);
    $display("target 1 %s: cache input %0.3f display and %0.3f writeback slots per clock, output %0.3f quads per clock",
             where, real'(slots_in[r][CLASS_DISPLAY]) / cycles,
             real'(slots_in[r][CLASS_WRITEBACK]) / cycles, real'(quads_out[r]) / cycles);
    // scale to one 16-line sink slice of both eyes, the unit of the budget rows
    rows = (r == REGION_QUAD) ? (limiter_quad_hi - limiter_quad_lo) : (limiter_row_hi - limiter_row_lo);
    $display("target 1 %s: %0.0f display slots per 16-line sink slice of both eyes, over the cycles in which either eye is in these rows",
             where, (rows == 0) ? 0.0 : real'(slots_in[r][CLASS_DISPLAY]) * 16.0 / real'(rows));
    $display("target 1 %s: lookup finished %0d display and %0d writeback passes, parked %0d, had no pass %0d, retry buffer full %0d, behind retry %0d",
             where, look_cnt[r][LOOK_DISPLAY], look_cnt[r][LOOK_WRITEBACK],
             look_cnt[r][LOOK_PARKED], look_cnt[r][LOOK_EMPTY], look_cnt[r][LOOK_RETRY_FULL],
             look_cnt[r][LOOK_BEHIND]);
    $display("target 1 %s: lookup stalled on output %0d, queue %0d, set without a free way %0d, MSHR cap %0d, MSHR full %0d, other %0d (%0d with a writeback pass)",
             where, look_cnt[r][LOOK_OUTPUT], look_cnt[r][LOOK_QUEUE], look_cnt[r][LOOK_NO_WAY],
             look_cnt[r][LOOK_MSHR_CAP], look_cnt[r][LOOK_MSHR_FULL], look_cnt[r][LOOK_OTHER],
             look_be_stalls[r]);
    $display("target 1 %s: in MSHR stalls the context's head read was issued %0d, held by bucket %0d, cap %0d, ID list %0d, AR backpressure %0d, arbitration %0d, none queued %0d",
             where, mshr_reads[r][READ_ISSUED], mshr_reads[r][READ_BUCKET],
             mshr_reads[r][READ_CAP], mshr_reads[r][READ_ID], mshr_reads[r][READ_AR],
             mshr_reads[r][READ_OTHER], mshr_reads[r][READ_NONE]);
    foreach (ctxs[i]) begin
      int c = ctxs[i];
      $display("target 1 %s: ctx %0d head read cycles issued %0d, bucket %0d, cap %0d, ID list %0d, AR backpressure %0d, arbitration %0d",
               where, c, head_reads[r][c][READ_ISSUED], head_reads[r][c][READ_BUCKET],
               head_reads[r][c][READ_CAP], head_reads[r][c][READ_ID], head_reads[r][c][READ_AR],
               head_reads[r][c][READ_OTHER]);
    end
    for (int c = 4; c < 7; c++) begin
      $display("target 1 %s: ctx %0d writeback slots into the cache %0d, cycles at the compare stage %0d, passes finished %0d, parked %0d, retry buffer mean %0.1f",
               where, c, be_slots_in[r][c], be_look[r][c][0], be_look[r][c][1], be_look[r][c][2],
               real'(be_retry_sum[r][c]) / cycles);
    end
    $display("target 1 %s: cache output held by the filter %0d cycles, eye queue heads waiting on fills %0d and %0d cycles",
             where, out_stalled[r], heads_waiting[r][0], heads_waiting[r][1]);
    $display("target 1 %s: fills in flight mean %0.1f, largest %0d MSHRs, read bursts in flight mean %0.1f, largest %0d",
             where, real'(mshr_class_sum[r][CLASS_DISPLAY] + mshr_class_sum[r][CLASS_WRITEBACK]) / cycles,
             mshr_total_max[r],
             real'(bursts_sum[r]) / cycles, bursts_max[r]);
    $display("target 1 %s: MSHR occupancy display mean %0.1f, largest %0d, writeback mean %0.1f, largest %0d",
             where, real'(mshr_class_sum[r][CLASS_DISPLAY]) / cycles,
             mshr_class_max[r][CLASS_DISPLAY], real'(mshr_class_sum[r][CLASS_WRITEBACK]) / cycles,
             mshr_class_max[r][CLASS_WRITEBACK]);
    foreach (ctxs[i]) begin
      int c = ctxs[i];
      $display("target 1 %s: ctx %0d MSHRs mean %0.1f, largest %0d", where, c,
               real'(mshr_ctx_sum[r][c]) / cycles, mshr_ctx_max[r][c]);
    end
    $display("target 1 %s: effective fill latency, allocation to line valid, display %s",
             where, latency_text(r, CLASS_DISPLAY));
    $display("target 1 %s: effective fill latency, allocation to line valid, writeback %s",
             where, latency_text(r, CLASS_WRITEBACK));
    $display("target 1 %s: read burst latency, AR to last R, %s", where,
             latency_text(r, 2));
  endfunction

  // ---------------------------------------------------------------------------
  // fill latency by part

  // Every display fill is split along the read that completes it, from MSHR
  // allocation to the line being valid. The parts add up to the fill latency.
  typedef enum int {
    PART_PICK,
    PART_TO_MASTER,
    PART_Q_PASS,
    PART_Q_BEHIND,
    PART_Q_REFILL,
    PART_Q_BUCKET,
    PART_Q_CAP,
    PART_Q_ID_SHARE,
    PART_Q_ID_BUSY,
    PART_Q_AR,
    PART_Q_ARBITRATION,
    PART_AR_WAIT,
    PART_DRAWN,
    PART_ID_ORDER,
    PART_R_CHANNEL,
    PART_TO_LINE,
    PARTS
  } part_e;

  localparam int PART_TAGS = 2 * TC_MSHRS;
  localparam int PART_Q_FIRST = PART_Q_PASS;
  localparam int PART_Q_LAST = PART_Q_ARBITRATION;

  longint unsigned part_alloc[TC_MSHRS];
  bit [1:0]        part_region[TC_MSHRS];
  bit              part_rt[TC_MSHRS];
  longint unsigned part_pick[PART_TAGS];
  longint unsigned part_intake[PART_TAGS];
  longint unsigned part_issue[PART_TAGS];
  longint unsigned part_ar[PART_TAGS];
  longint unsigned part_r[PART_TAGS];
  int              part_drawn[PART_TAGS];
  int              part_order[PART_TAGS];
  longint unsigned part_queue[PART_TAGS][PARTS];
  int              part_waiting[NUM_CTX][$];
  int              part_on_id[16][$];
  int              part_ar_tag = -1;
  longint unsigned part_sum[REGIONS][PARTS];
  longint unsigned part_fills[REGIONS];
  longint unsigned part_ids_held[REGIONS][NUM_CTX];
  longint unsigned part_reads_out[REGIONS][NUM_CTX];
  longint unsigned part_issued_on[REGIONS][16];
  longint unsigned part_cycles[REGIONS];
  int              part_id[PART_TAGS];
  longint unsigned part_order_on[REGIONS][16];
  longint unsigned part_last_on[REGIONS][16];
  longint unsigned part_over_share[REGIONS][NUM_CTX];
  longint unsigned part_share_changes[REGIONS];
  int              part_share_last = -1;

  function automatic void part_clear();
    foreach (part_sum[r, k]) part_sum[r][k] = 0;
    foreach (part_fills[r]) part_fills[r] = 0;
    foreach (part_ids_held[r, c]) part_ids_held[r][c] = 0;
    foreach (part_reads_out[r, c]) part_reads_out[r][c] = 0;
    foreach (part_issued_on[r, i]) part_issued_on[r][i] = 0;
    foreach (part_cycles[r]) part_cycles[r] = 0;
    foreach (part_order_on[r, i]) part_order_on[r][i] = 0;
    foreach (part_last_on[r, i]) part_last_on[r][i] = 0;
    foreach (part_over_share[r, c]) part_over_share[r][c] = 0;
    foreach (part_share_changes[r]) part_share_changes[r] = 0;
  endfunction

  // what keeps the reads of a context in the read master's queue this cycle
  function automatic part_e part_queue_kind(input int c);
    bit share_held = 1'b0;
    if (!u_dut.u_axi_rd.q_valid[c]) return PART_Q_REFILL;
    if (!u_dut.u_axi_rd.bucket_ok[c]) return PART_Q_BUCKET;
    if (!u_dut.u_axi_rd.cap_ok[c]) return PART_Q_CAP;
    if (!u_dut.u_axi_rd.id_ok[c]) begin
      for (int i = NUM_CTX; i < 16; i++) begin
        if (u_dut.u_axi_rd.id_cnt_r[i] == 0 &&
            u_dut.u_axi_rd.lend_held_r[c] >= u_dut.u_axi_rd.share_r[c]) begin
          share_held = 1'b1;
        end
      end
      return share_held ? PART_Q_ID_SHARE : PART_Q_ID_BUSY;
    end
    if (!u_dut.u_axi_rd.ar_free) return PART_Q_AR;
    return PART_Q_ARBITRATION;
  endfunction

  function automatic void part_step(input bit [1:0] regions);
    int tag;
    int m;
    int c;
    int head_tag;
    longint unsigned total;
    longint unsigned parts[PARTS];

    // allocations and picks in the cache
    for (int g = 0; g < slr_tcache_pkg::MSHR_GROUPS; g++) begin
      if (u_dut.u_tcache.u_mshr.taken[g]) begin
        m = int'(u_dut.u_tcache.u_mshr.taken_mshr[g]);
        part_alloc[m] = cycle;
        part_region[m] = regions;
        part_rt[m] = u_dut.u_tcache.u_mshr.taken_info[g].rt;
      end
    end
    if (u_dut.u_tcache.u_mshr.pick_valid) begin
      tag = 2 * int'(u_dut.u_tcache.u_mshr.pick) + int'(u_dut.u_tcache.u_mshr.pick_row);
      part_pick[tag] = cycle;
    end

    // waits in the read master's queues, by what holds each context's head
    for (c = 0; c < NUM_CTX; c++) begin
      part_e kind;
      if (part_waiting[c].size() == 0) continue;
      kind = part_queue_kind(c);
      head_tag = -1;
      if (u_dut.u_axi_rd.issue && int'(u_dut.u_axi_rd.issue_ctx) == c) begin
        kind = PART_Q_BEHIND;
        if (u_dut.u_axi_rd.q_head[c].client == RD_CLIENT_TCACHE) begin
          head_tag = int'(u_dut.u_axi_rd.q_head[c].tag);
        end
      end
      foreach (part_waiting[c][k]) begin
        tag = part_waiting[c][k];
        part_queue[tag][(tag == head_tag && k == 0) ? PART_Q_PASS : kind]++;
      end
    end

    // issue and intake at the read master
    if (u_dut.u_axi_rd.issue) begin
      c = int'(u_dut.u_axi_rd.issue_ctx);
      if (u_dut.u_axi_rd.q_head[c].client == RD_CLIENT_TCACHE) begin
        tag = int'(u_dut.u_axi_rd.q_head[c].tag);
        if (part_waiting[c].size() != 0 && part_waiting[c][0] == tag) begin
          void'(part_waiting[c].pop_front());
        end
        part_issue[tag] = cycle;
        part_id[tag] = int'(u_dut.u_axi_rd.issue_id);
      end
      for (int r = 0; r < REGIONS; r++) begin
        if (regions[r]) part_issued_on[r][int'(u_dut.u_axi_rd.issue_id)]++;
      end
    end
    if (u_dut.u_axi_rd.intake && u_dut.u_axi_rd.intake_client == RD_CLIENT_TCACHE) begin
      tag = int'(u_dut.u_axi_rd.intake_entry.tag);
      c = int'(u_dut.u_axi_rd.intake_ctx);
      part_intake[tag] = cycle;
      for (int k = 0; k < PARTS; k++) part_queue[tag][k] = 0;
      part_waiting[c].push_back(tag);
    end

    // address and data channels
    if (arvalid && arready) begin
      part_on_id[arid].push_back(part_ar_tag);
      if (part_ar_tag >= 0) part_ar[part_ar_tag] = cycle;
    end
    if (u_dut.u_axi_rd.issue) begin
      c = int'(u_dut.u_axi_rd.issue_ctx);
      part_ar_tag = (u_dut.u_axi_rd.q_head[c].client == RD_CLIENT_TCACHE) ?
          int'(u_dut.u_axi_rd.q_head[c].tag) : -1;
    end
    if (rvalid && rready && rlast && part_on_id[rid].size() != 0) begin
      tag = part_on_id[rid].pop_front();
      if (tag >= 0) begin
        part_r[tag] = cycle;
        part_drawn[tag] = int'(mem.r_drawn);
        part_order[tag] = int'(mem.r_order_wait);
      end
    end

    // split each completed display fill along its last read
    if (u_dut.u_tcache.u_mshr.o_done_valid) begin
      m = int'(u_dut.u_tcache.u_mshr.rsp_mshr);
      tag = 2 * m + int'(u_dut.u_tcache.u_mshr.rsp_row);
      if (part_rt[m] && part_region[m] != '0) begin
        foreach (parts[k]) parts[k] = 0;
        parts[PART_PICK] = part_pick[tag] - part_alloc[m];
        parts[PART_TO_MASTER] = part_intake[tag] - part_pick[tag];
        for (int k = PART_Q_FIRST; k <= PART_Q_LAST; k++) parts[k] = part_queue[tag][k];
        parts[PART_AR_WAIT] = part_ar[tag] - part_issue[tag];
        parts[PART_DRAWN] = longint'(part_drawn[tag]);
        parts[PART_ID_ORDER] = longint'(part_order[tag]);
        parts[PART_R_CHANNEL] = part_r[tag] - part_ar[tag] - parts[PART_DRAWN]
            - parts[PART_ID_ORDER];
        parts[PART_TO_LINE] = cycle - part_r[tag];
        total = 0;
        foreach (parts[k]) total += parts[k];
        if (total != cycle - part_alloc[m]) begin
          env.check_fail($sformatf("fill parts of MSHR %0d add to %0d cycles, fill took %0d", m,
                                   total, cycle - part_alloc[m]));
        end
        for (int r = 0; r < REGIONS; r++) begin
          if (!part_region[m][r]) continue;
          part_fills[r]++;
          part_last_on[r][part_id[tag]]++;
          part_order_on[r][part_id[tag]] += parts[PART_ID_ORDER];
          foreach (parts[k]) part_sum[r][k] += parts[k];
        end
      end
    end

    // IDs held and reads outstanding per context
    for (int r = 0; r < REGIONS; r++) begin
      if (!regions[r]) continue;
      part_cycles[r]++;
      if (part_share_last >= 0 && int'(u_dut.u_axi_rd.share_r) != part_share_last) begin
        part_share_changes[r]++;
      end
      for (c = 0; c < NUM_CTX; c++) begin
        if (u_dut.u_axi_rd.lend_held_r[c] > u_dut.u_axi_rd.share_r[c]) part_over_share[r][c]++;
      end
      for (int i = 0; i < 16; i++) begin
        if (u_dut.u_axi_rd.id_cnt_r[i] != 0) begin
          c = int'(u_dut.u_axi_rd.id_ctx_r[i]);
          part_ids_held[r][c]++;
          part_reads_out[r][c] += u_dut.u_axi_rd.id_cnt_r[i];
        end
      end
    end
    part_share_last = int'(u_dut.u_axi_rd.share_r);
  endfunction

  function automatic void part_report(input int r, input int ctxs[5]);
    string where = (r == REGION_QUAD) ? "quad rows" : "measured rows";
    real fills = (part_fills[r] == 0) ? 1.0 : real'(part_fills[r]);
    real cycles = (part_cycles[r] == 0) ? 1.0 : real'(part_cycles[r]);
    real queue = 0.0;
    real total = 0.0;
    string ids = "";
    for (int k = PART_Q_FIRST; k <= PART_Q_LAST; k++) queue += real'(part_sum[r][k]);
    for (int k = 0; k < PARTS; k++) total += real'(part_sum[r][k]);
    $display("fill parts %s: %0d display fills, mean %0.1f cycles from MSHR allocation to line valid along the read that completes them",
             where, part_fills[r], total / fills);
    $display("fill parts %s: cache %0.1f (MSHR pick %0.1f, to read master %0.1f)", where,
             real'(part_sum[r][PART_PICK] + part_sum[r][PART_TO_MASTER]) / fills,
             real'(part_sum[r][PART_PICK]) / fills, real'(part_sum[r][PART_TO_MASTER]) / fills);
    $display("fill parts %s: read master queue %0.1f (pass %0.2f, behind own reads %0.2f, refill %0.2f, bucket %0.2f, OUT_CAP %0.2f, ID share %0.2f, ID busy %0.2f, AR backpressure %0.2f, round robin %0.2f)",
             where, queue / fills, real'(part_sum[r][PART_Q_PASS]) / fills,
             real'(part_sum[r][PART_Q_BEHIND]) / fills, real'(part_sum[r][PART_Q_REFILL]) / fills,
             real'(part_sum[r][PART_Q_BUCKET]) / fills, real'(part_sum[r][PART_Q_CAP]) / fills,
             real'(part_sum[r][PART_Q_ID_SHARE]) / fills,
             real'(part_sum[r][PART_Q_ID_BUSY]) / fills, real'(part_sum[r][PART_Q_AR]) / fills,
             real'(part_sum[r][PART_Q_ARBITRATION]) / fills);
    $display("fill parts %s: AR register to handshake %0.1f, drawn latency %0.1f, behind earlier reads of the ID %0.1f, R channel %0.1f, R beat to line valid %0.1f",
             where, real'(part_sum[r][PART_AR_WAIT]) / fills, real'(part_sum[r][PART_DRAWN]) / fills,
             real'(part_sum[r][PART_ID_ORDER]) / fills, real'(part_sum[r][PART_R_CHANNEL]) / fills,
             real'(part_sum[r][PART_TO_LINE]) / fills);
    foreach (ctxs[i]) begin
      int c = ctxs[i];
      real held = real'(part_ids_held[r][c]) / cycles;
      $display("fill parts %s: ctx %0d holds %0.2f IDs with %0.1f reads outstanding, %0.1f per ID",
               where, c, held, real'(part_reads_out[r][c]) / cycles,
               (part_ids_held[r][c] == 0) ? 0.0
               : real'(part_reads_out[r][c]) / real'(part_ids_held[r][c]));
    end
    for (int i = 0; i < 16; i++) begin
      ids = {ids, $sformatf(" %0d", part_issued_on[r][i])};
    end
    $display("fill parts %s: reads issued on IDs 0 to 15:%s", where, ids);
    ids = "";
    for (int i = 0; i < 16; i++) begin
      ids = {ids, $sformatf(" %0.1f", (part_last_on[r][i] == 0) ? 0.0
                            : real'(part_order_on[r][i]) / real'(part_last_on[r][i]))};
    end
    $display("fill parts %s: wait behind earlier reads of the ID per completing read, IDs 0 to 15:%s",
             where, ids);
    $display("fill parts %s: lendable ID share changed %0d times, ctx 0 over its share %0d and ctx 1 %0d of %0d cycles",
             where, part_share_changes[r], part_over_share[r][0], part_over_share[r][1],
             part_cycles[r]);
  endfunction

  // ---------------------------------------------------------------------------
  // display slots of the measured rows by kind, and slot cycles lost

  typedef enum int {
    SLOT_BACKGROUND,
    SLOT_LAYER_FULL,
    SLOT_LAYER_PART,
    SLOT_MESH_QUAD,
    SLOT_KINDS
  } slot_kind_e;

  typedef enum int {
    IDLE_READY,
    IDLE_FRAME_START,
    IDLE_SLICE_START,
    IDLE_BACKLOG,
    IDLE_PREFETCH,
    IDLE_POSE,
    IDLE_KINDS
  } idle_kind_e;

  int              sched_frame[2] = '{-1, -1};
  int              sched_row[2] = '{0, 0};
  longint unsigned budget_slots[REGIONS][2][NUM_LAYERS][SLOT_KINDS];
  longint unsigned budget_bg[REGIONS][2];
  longint unsigned budget_groups[REGIONS][2];
  longint unsigned budget_cut_groups[REGIONS][2];
  longint unsigned budget_cut_slots[REGIONS][2];
  longint unsigned budget_pairs[REGIONS][2];
  longint unsigned budget_redone[REGIONS][2];
  longint unsigned budget_prefetch[REGIONS][2];
  longint unsigned budget_cycles[REGIONS];
  longint unsigned budget_busy[REGIONS];
  longint unsigned budget_stalled[REGIONS];
  longint unsigned budget_idle_behind[REGIONS];
  longint unsigned budget_idle[REGIONS][2][IDLE_KINDS];
  bit              budget_pair_seen[2][int];

  function automatic void budget_clear();
    foreach (budget_slots[r, e, l, k]) budget_slots[r][e][l][k] = 0;
    foreach (budget_bg[r, e]) begin
      budget_bg[r][e] = 0;
      budget_groups[r][e] = 0;
      budget_cut_groups[r][e] = 0;
      budget_cut_slots[r][e] = 0;
      budget_pairs[r][e] = 0;
      budget_redone[r][e] = 0;
      budget_prefetch[r][e] = 0;
    end
    foreach (budget_cycles[r]) begin
      budget_cycles[r] = 0;
      budget_busy[r] = 0;
      budget_stalled[r] = 0;
      budget_idle_behind[r] = 0;
    end
    foreach (budget_idle[r, e, k]) budget_idle[r][e][k] = 0;
    foreach (budget_pair_seen[e]) budget_pair_seen[e].delete();
    sched_frame = '{-1, -1};
  endfunction

  function automatic bit [1:0] budget_regions(input int frame, input int row);
    bit [1:0] regions = '0;
    if (frame == limiter_frame && row >= limiter_row_lo && row < limiter_row_hi) begin
      regions[REGION_FRAME] = 1'b1;
      regions[REGION_QUAD] = (row >= limiter_quad_lo && row < limiter_quad_hi);
    end
    return regions;
  endfunction

  // first reason that holds an eye's next row pair
  function automatic idle_kind_e idle_kind(input int e);
    if (u_dut.u_sched.u_rt.o_rt_ok[e]) return IDLE_READY;
    if (!u_dut.u_sched.u_rt.pace_ok[e]) begin
      if (u_dut.u_sched.u_rt.frame_start[e]) return IDLE_FRAME_START;
      if (u_dut.u_sched.u_rt.slice_start[e]) return IDLE_SLICE_START;
      return IDLE_BACKLOG;
    end
    if (u_dut.u_sched.u_rt.pf_state_r[e] != slr_sched_pkg::PF_READY) return IDLE_PREFETCH;
    return IDLE_POSE;
  endfunction

  always @(posedge clk) begin
    if (rst_n && limiter_on) begin
      slot_t    slot;
      bit [1:0] regions;
      bit [1:0] now;
      bit       idle;
      bit       behind;
      int       e;
      int       key;

      // sort each display slot by its own eye, frame and row
      slot = u_dut.u_sched.o_slot;
      if (u_dut.u_sched.o_slot_valid && u_dut.u_sched.i_slot_ready && !slot.be) begin
        logic [GROUP_PIX-1:0] live_pix;
        e = int'(slot.eye);
        if (slot.first && slot.sof) begin
          sched_frame[e]++;
          budget_pair_seen[e].delete();
        end
        sched_row[e] = int'(slot.y);
        regions = budget_regions(sched_frame[e], sched_row[e]);
        for (int q = 0; q < GROUP_QUADS; q++) begin
          live_pix[NUM_PIX*q+:NUM_PIX] = {NUM_PIX{slot.live_quads[q]}};
        end
        for (int r = 0; r < REGIONS; r++) begin
          if (!regions[r]) continue;
          if (slot.first) begin
            budget_groups[r][e]++;
            if (slot.live_quads != '1) budget_cut_groups[r][e]++;
            if (slot.x == '0) begin
              key = int'(slot.y);
              if (budget_pair_seen[e].exists(key)) begin
                budget_redone[r][e]++;
              end else begin
                budget_pairs[r][e]++;
              end
            end
          end
          if (slot.live_quads != '1) budget_cut_slots[r][e]++;
          if (slot.bg) begin
            budget_bg[r][e]++;
          end else if (!slot.group) begin
            budget_slots[r][e][slot.layer][SLOT_MESH_QUAD]++;
          end else if (slot.mask == live_pix) begin
            budget_slots[r][e][slot.layer][SLOT_LAYER_FULL]++;
          end else begin
            budget_slots[r][e][slot.layer][SLOT_LAYER_PART]++;
          end
        end
        if (slot.first && slot.x == '0) begin
          budget_pair_seen[e][int'(slot.y)] = 1'b1;
        end
      end

      // prefetch requests of the eyes
      if (u_dut.u_sched.o_pf_valid && u_dut.u_sched.i_pf_ready) begin
        e = int'(u_dut.u_sched.o_pf.eye);
        regions = budget_regions(sched_frame[e], sched_row[e]);
        for (int r = 0; r < REGIONS; r++) begin
          if (regions[r]) budget_prefetch[r][e]++;
        end
      end

      // count slot cycles, and idle ones while an eye is behind its lead target
      now = budget_regions(sched_frame[0], sched_row[0])
            | budget_regions(sched_frame[1], sched_row[1]);
      idle = !u_dut.u_sched.o_slot_valid;
      behind = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (u_dut.u_sched.u_rt.due[k] && u_dut.u_sched.u_rt.i_glb.eye_en[k]) behind = 1'b1;
      end
      for (int r = 0; r < REGIONS; r++) begin
        if (!now[r]) continue;
        budget_cycles[r]++;
        if (u_dut.u_sched.o_slot_valid && u_dut.u_sched.i_slot_ready) budget_busy[r]++;
        if (u_dut.u_sched.o_slot_valid && !u_dut.u_sched.i_slot_ready) budget_stalled[r]++;
        if (idle && behind) begin
          budget_idle_behind[r]++;
          for (int k = 0; k < 2; k++) begin
            if (u_dut.u_sched.u_rt.due[k] && u_dut.u_sched.u_rt.i_glb.eye_en[k]) begin
              budget_idle[r][k][idle_kind(k)]++;
            end
          end
        end
      end
    end
  end

  function automatic void budget_report(input int r);
    string where = (r == REGION_QUAD) ? "quad rows" : "measured rows";
    int rows = (r == REGION_QUAD) ? (limiter_quad_hi - limiter_quad_lo)
        : (limiter_row_hi - limiter_row_lo);
    real scale = (rows == 0) ? 0.0 : 16.0 / real'(rows);
    longint unsigned total = 0;
    for (int e = 0; e < 2; e++) begin
      longint unsigned eye_total = budget_bg[r][e];
      foreach (budget_slots[r][e][l, k]) eye_total += budget_slots[r][e][l][k];
      total += eye_total;
      $display("target 1 %s slots eye %0d: %0d slots, %0d groups in %0d row pairs (%0d redone, %0d skipped), background %0d",
               where, e, eye_total, budget_groups[r][e], budget_pairs[r][e], budget_redone[r][e],
               rows / 2 - int'(budget_pairs[r][e]), budget_bg[r][e]);
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (budget_slots[r][e][l][SLOT_LAYER_FULL] + budget_slots[r][e][l][SLOT_LAYER_PART]
            + budget_slots[r][e][l][SLOT_MESH_QUAD] == 0) continue;
        $display("target 1 %s slots eye %0d layer %0d: %0d group slots covering every live pixel, %0d covering some, %0d quad slots",
                 where, e, l, budget_slots[r][e][l][SLOT_LAYER_FULL],
                 budget_slots[r][e][l][SLOT_LAYER_PART], budget_slots[r][e][l][SLOT_MESH_QUAD]);
      end
      $display("target 1 %s slots eye %0d: %0d groups cut by the line end with %0d slots, %0d mesh prefetches (no slot)",
               where, e, budget_cut_groups[r][e], budget_cut_slots[r][e], budget_prefetch[r][e]);
    end
    $display("target 1 %s slots: %0.0f display slots per 16-line sink slice of both eyes from the rows of the slots (budget 8640)",
             where, real'(total) * scale);
    $display("target 1 %s slot path: %0d cycles, slot issued %0d, held by the mesh stage %0d, idle while an eye is behind its lead target %0d",
             where, budget_cycles[r], budget_busy[r], budget_stalled[r], budget_idle_behind[r]);
    for (int e = 0; e < 2; e++) begin
      $display("target 1 %s slot path idle, eye %0d behind: could start %0d, frame start pacing %0d, slice start pacing %0d, backlog pacing %0d, prefetch %0d, pose %0d",
               where, e, budget_idle[r][e][IDLE_READY], budget_idle[r][e][IDLE_FRAME_START],
               budget_idle[r][e][IDLE_SLICE_START], budget_idle[r][e][IDLE_BACKLOG],
               budget_idle[r][e][IDLE_PREFETCH], budget_idle[r][e][IDLE_POSE]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // held frames and row checks

  typedef struct {
    int pixels;
    int mismatches;
    int fill_beats;
    int alternate;
    int missing;
    int released;
    int released_beats;
    int released_last_line;
  } row_check_t;

  // Pixel of frame f as the sink holds it, complete or still arriving.
  function automatic bit seen_pixel(input int eye, input int frame, input int index,
                                    output int unsigned word);
    if (frame < 0) begin
      word = 0;
      return 1'b0;
    end
    return (eye == 0) ? sink0.get_pixel(frame, index, word) : sink1.get_pixel(frame, index, word);
  endfunction

  // Check a pixel against the model with the layers of some of the eye's
  // contexts in their fill colours. A display pass that waits on a limited
  // context while its eye is below the lead floor completes that way, so
  // such a pixel is not a mismatch but still never shows its texels.
  function automatic bit released_pixel(input ref_eye_t cfg, input int x, input int y,
                                        input int unsigned seen, output int owners);
    int ctxs[$];
    for (int l = 0; l < 4; l++) begin
      if (cfg.layer[l].owner_valid && cfg.layer[l].enable) begin
        int c = cfg.layer[l].owner_ctx & 7;
        bit listed = 1'b0;
        foreach (ctxs[i]) begin
          listed |= (ctxs[i] == c);
        end
        if (!listed) begin
          ctxs.push_back(c);
        end
      end
    end

    // try every set of owners shown in their fill colours
    for (int chosen = 1; chosen < (1 << ctxs.size()); chosen++) begin
      ref_eye_t fill_cfg = cfg;
      int unsigned expected;
      bit prot;
      owners = 0;
      foreach (ctxs[i]) begin
        if (chosen[i]) begin
          fill_cfg.ctx_halted[ctxs[i]] = 1'b1;
          owners |= 1 << ctxs[i];
        end
      end
      slr_ref_pkg::compose_display_pixel(fill_cfg, x, y, expected, prot);
      if (seen == expected) begin
        return 1'b1;
      end
    end
    owners = 0;
    return 1'b0;
  endfunction

  // Compare rows row_lo to row_hi - 1 of a held frame with the model of cfg.
  // With use_alt set a pixel may equal the model of alt_cfg instead. Beats
  // of underrun fill are counted apart. Sharpen must be off.
  function automatic void compare_rows(input int eye, input int frame, input ref_eye_t cfg,
                                       input ref_eye_t alt_cfg, input bit use_alt,
                                       input int row_lo, input int row_hi,
                                       inout row_check_t result);
    int width = cfg.width;
    if (cfg.sharp_en) begin
      env.check_fail("compare_rows needs sharpen off");
      return;
    end
    for (int y = row_lo; y < row_hi; y++) begin
      for (int x = 0; x < width; x += 2) begin
        int unsigned seen[2];
        bit held = 1'b1;
        bit beat_released = 1'b0;
        for (int k = 0; k < 2; k++) begin
          held &= seen_pixel(eye, frame, y * width + x + k, seen[k]);
        end
        result.pixels += 2;
        if (!held) begin
          result.missing += 2;
          continue;
        end
        if (seen[0] == env.underrun_color && seen[1] == env.underrun_color) begin
          result.fill_beats++;
          continue;
        end
        for (int k = 0; k < 2; k++) begin
          int unsigned expected;
          int unsigned other;
          int owners;
          bit prot;
          slr_ref_pkg::compose_display_pixel(cfg, x + k, y, expected, prot);
          if (seen[k] == expected) begin
            continue;
          end
          if (use_alt) begin
            slr_ref_pkg::compose_display_pixel(alt_cfg, x + k, y, other, prot);
            if (seen[k] == other) begin
              result.alternate++;
              continue;
            end
          end
          if (released_pixel(cfg, x + k, y, seen[k], owners)) begin
            result.released++;
            if (!beat_released) result.released_beats++;
            beat_released = 1'b1;
            if (y == cfg.height - 1) begin
              result.released_last_line++;
            end
            if (result.released <= 4) begin
              $display("  fill colour eye %0d frame %0d (%0d,%0d): contexts %b shown in their fill colours",
                       eye, frame, x + k, y, owners[7:0]);
            end
            continue;
          end
          result.mismatches++;
          if (result.mismatches <= 10) begin
            $display("  mismatch eye %0d frame %0d (%0d,%0d): expected r%0d g%0d b%0d seen r%0d g%0d b%0d",
                     eye, frame, x + k, y, chan(expected, 0), chan(expected, 1),
                     chan(expected, 2), chan(seen[k], 0), chan(seen[k], 1), chan(seen[k], 2));
          end
        end
      end
    end
  endfunction

  // A run whose fill beats or released pixels are a target figure names
  // the miss in fill_tag or release_tag. A run that bounds its released
  // pixels itself sets release_allowed.
  function automatic void report_rows(input string what, input row_check_t result,
                                      input bit fill_allowed, input string fill_tag = "",
                                      input string release_tag = "",
                                      input bit release_allowed = 1'b0);
    env.checks_done++;
    note($sformatf("%s: %0d pixels, %0d differ, %0d fill beats, %0d not held, %0d matched the alternative, %0d in fill colours (%0d on the last line)",
                   what, result.pixels, result.mismatches, result.fill_beats, result.missing,
                   result.alternate, result.released, result.released_last_line));
    if (result.mismatches != 0) begin
      env.check_fail($sformatf("%s: %0d pixels differ from the model", what, result.mismatches));
    end
    if (result.missing != 0) begin
      env.check_fail($sformatf("%s: %0d pixels are not held by the sink", what, result.missing));
    end
    if (result.fill_beats != 0 && !fill_allowed && fill_tag != "") begin
      env.target_miss(fill_tag, $sformatf("%s: %0d beats of underrun fill", what,
                                          result.fill_beats));
    end else if (result.fill_beats != 0 && !fill_allowed) begin
      env.check_fail($sformatf("%s: %0d beats of underrun fill", what, result.fill_beats));
    end
    if (result.released != 0 && !fill_allowed && !release_allowed && release_tag != "") begin
      env.target_miss(release_tag, $sformatf("%s: %0d pixels in %0d beats show fill colours in place of texels, released below the lead floor",
                                             what, result.released, result.released_beats));
    end else if (result.released != 0 && !fill_allowed && !release_allowed) begin
      env.check_fail($sformatf("%s: %0d pixels show fill colours in place of texels, released below the lead floor",
                               what, result.released));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // common steps

  // Reset the block and the memory, keeping memory contents and sink frames.
  task automatic target_reset();
    apb_flush();
    note("block reset");
    frames_before_reset[0] = frames_of(0);
    frames_before_reset[1] = frames_of(1);
    underruns_before_reset[0] = sink0.underrun_beats;
    underruns_before_reset[1] = sink1.underrun_beats;
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    env.mirror_reset();
    env.scoreboard_reset();
    @(negedge clk);
  endtask

  // Drain at the line time of a 2250-line raster at 120 Hz, with the active
  // part at the beat rate of a 2250-pixel line, so a narrow panel keeps the
  // line time of the full panel.
  task automatic sink_timing_lines(input int width);
    int active = int'((width / 2) * 256.0 / 173.0) + 1;
    sink_timing(173, LINE_CYCLES_120HZ - active, 2 * LINE_CYCLES_120HZ);
  endtask

  // Rows of an eye texture that panel rows 0 to rows - 1 sample at any angle
  // up to angle_max, at the magnification and centre of the target runs.
  function automatic void sampled_band(input int width, input int height, input int rows,
                                       input real angle_max, input int tex_size, input real step,
                                       output int row_lo, output int row_hi);
    real lo = 1.0e9;
    real hi = -1.0e9;
    for (int step = -20; step <= 20; step++) begin
      real theta = step / 20.0 * angle_max * 3.14159265358979 / 180.0;
      for (int corner = 0; corner < 4; corner++) begin
        real px = (corner % 2 == 0) ? 0.0 : real'(width);
        real py = (corner / 2 == 0) ? 0.0 : real'(rows);
        real ty = tex_size / 2.0 + ($sin(theta) * (px - width / 2.0) +
                                    $cos(theta) * (py - height / 2.0)) * step;
        if (ty < lo) lo = ty;
        if (ty > hi) hi = ty;
      end
    end
    row_lo = int'(lo) - 4;
    row_hi = int'(hi) + 4;
    if (row_lo < 0) row_lo = 0;
    if (row_hi > tex_size - 1) row_hi = tex_size - 1;
  endfunction

  // ways and caps of the best-effort contexts
  bit [7:0] be_ways = 8'b1100_0000;
  int       be_caps = 16;
  int       be_read_caps = 16;

  // Open best-effort contexts 4 to 6 at weights 1, 2 and 4, each with its
  // ring stocked with full-scale writeback jobs of alternate eyes.
  function automatic void be_open(input int jobs, input int ring_log2, input bit [1:0] eyes);
    for (int i = 0; i < BE_COUNT; i++) begin
      int ctx = BE_FIRST + i;
      ctx_open(ctx, .weight(be_weight(i)), .ways(be_ways), .sid(be_sid(i)), .prot(NONSECURE),
               .best_effort(1'b1), .out_cap(be_read_caps), .mshr_cap(be_caps));
      env.ring_setup(ctx, RING_AREA + longint'(ctx) * 40'h1_0000, ring_log2);
      for (int j = 0; j < jobs; j++) begin
        eye_e eye = (eyes == 2'b11) ? eye_e'(j % 2) : (eyes[1] ? RIGHT : LEFT);
        job_submit(ctx, .kind(WRITEBACK), .dst(wb_dst(ctx, eye)), .scale(FULL), .eye(eye),
                   .fmt(RGBA8), .tag(j), .doorbell(j == jobs - 1));
      end
    end
  endfunction

  function automatic void be_bursts(output longint unsigned count[BE_COUNT]);
    for (int i = 0; i < BE_COUNT; i++) begin
      count[i] = mem.writes_of_user[be_sid(i)];
    end
  endfunction

  // Check that every best-effort context still has work and has not faulted.
  task automatic be_check_busy(input int jobs, input string when);
    logic [31:0] status;
    logic [31:0] cons;
    for (int i = 0; i < BE_COUNT; i++) begin
      int ctx = BE_FIRST + i;
      reg_read(env.caddr(ctx, C_STATUS), status);
      reg_read(env.caddr(ctx, C_RING_CONS), cons);
      note($sformatf("%s: ctx %0d C_STATUS 0x%0h, %0d of %0d jobs done", when, ctx, status,
                     cons[15:0], jobs));
      env.checks_done++;
      if (status[1]) begin
        env.check_fail($sformatf("best-effort ctx %0d halted", ctx));
      end
      if (!status[3] || int'(cons[15:0]) >= jobs) begin
        env.check_fail($sformatf("best-effort ctx %0d ran out of jobs %s, so its job was not active throughout",
                                 ctx, when));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // poses written before each slice boundary

  int pose_run = 0;
  int pose_width = 0;
  int pose_height = 0;
  int pose_done[2] = '{0, 0};
  int pose_seen[2] = '{0, 0};
  int pose_errors = 0;
  int pose_taken[2][int];

  // Reference configuration of the target 1 runs. The eye buffers keep the
  // lines that both eyes carry from one row pair to the next. Context 0 may
  // hold every MSHR with no read cap, because the compare stage serves both
  // display contexts in one order and a lower cap only leaves MSHRs idle.
  localparam bit [7:0] T1_EYE_WAYS = 8'b0001_1111;
  localparam int T1_EYE_MSHR_CAP = 128;
  localparam int T1_EYE_OUT_CAP = 255;
  localparam bit [7:0] T1_QUAD_WAYS = 8'b1110_0000;
  localparam int T1_QUAD_MSHR_CAP = 96;
  localparam int T1_QUAD_OUT_CAP = 192;
  localparam bit [7:0] T1_BE_WAYS = 8'b1100_0000;
  localparam int T1_BE_MSHR_CAP = 8;
  localparam int T1_BE_OUT_CAP = 16;
  localparam int T1_BE_MSHR_MAX = 16;

  function automatic real t1_angle(input int eye, input int slice);
    int phase = (slice + 16 * eye) % 64;
    return (phase < 32) ? -10.0 + 20.0 * phase / 32.0 : 10.0 - 20.0 * (phase - 32) / 32.0;
  endfunction

  // Texel steps per panel pixel and the eye-buffer size of a target run.
  // The reference load samples 1.3 eye-buffer texels and 1.0 quad texel
  // per output pixel. The light load magnifies both layers 1.3 times.
  real t1_eye_step = 1.0;
  real t1_quad_step = 1.0;
  int  t1_eye_size = EYE_TEX_SIZE;

  function automatic void t1_load(input bit light);
    t1_eye_step = light ? 1.0 / LIGHT_MAG : $sqrt(REFERENCE_EYE_DENSITY);
    t1_quad_step = light ? 1.0 / LIGHT_MAG : $sqrt(REFERENCE_QUAD_DENSITY);
    t1_eye_size = light ? EYE_TEX_SIZE : REFERENCE_EYE_SIZE;
  endfunction

  function automatic int quad_size(input int width);
    return ((int'((width / 2) * t1_quad_step) + 16) / 16) * 16;
  endfunction

  // Homographies of layers 0 and 1 of an eye for global slice g. Run 1 is
  // the display target run, run 2 the latency run with sub-texel steps.
  function automatic void slice_homography(input int eye, input int g, output hmat_t h0,
                                           output hmat_t h1);
    if (pose_run == 1) begin
      int quad = quad_size(pose_width);
      real angle = t1_angle(eye, g);
      make_homography(h0, angle, t1_eye_step, pose_width / 2.0, pose_height / 2.0,
                      t1_eye_size / 2.0, t1_eye_size / 2.0);
      make_homography(h1, angle, t1_quad_step, pose_width / 2.0, pose_height / 2.0,
                      quad / 2.0, quad / 2.0);
    end else begin
      real step = 0.25 * ((g + eye) % 4);
      make_homography(h0, 3.0, 0.75, 32.0, 32.0, 32.0 + step, 32.0 - step);
      h1 = h0;
    end
  endfunction

  function automatic void slice_pose(input int eye, input int g);
    hmat_t h0;
    hmat_t h1;
    slice_homography(eye, g, h0, h1);
    if (pose_run == 1) begin
      pose_write(.eye(eye_e'(eye)), .h(h0), .layer(0), .commit(1'b0));
      pose_write(.eye(eye_e'(eye)), .h(h1), .layer(1), .x0(pose_width / 4),
                 .y0(pose_height / 4), .x1(3 * pose_width / 4), .y1(3 * pose_height / 4));
    end else begin
      pose_write(.eye(eye_e'(eye)), .h(h0), .layer(0));
    end
  endfunction

  // Model configuration of slice g, from the bindings now active.
  function automatic ref_eye_t slice_cfg(input int eye, input int g);
    ref_eye_t cfg = env.active_cfg[eye];
    hmat_t h0;
    hmat_t h1;
    slice_homography(eye, pose_taken[eye].exists(g) ? pose_taken[eye][g] : g, h0, h1);
    cfg.layer[0].h = h0;
    cfg.layer[1].h = h1;
    return cfg;
  endfunction

  // After slice g of an eye starts, write the pose of slice g + 1. A slice
  // whose first row pair is skipped after an underrun shows no first slot,
  // so it and the slices up to the next one seen keep the last pose written.
  function automatic void pose_follow(input int spf);
    for (int e = 0; e < 2; e++) begin
      if (env.eyes_on[e] && slice_count[e] != pose_seen[e]) begin
        int g = slice_frame[e] * spf + slice_last_y[e] / SLICE_LINES;
        pose_seen[e] = slice_count[e];
        if (g < pose_done[e]) begin
          pose_errors++;
          env.check_fail($sformatf("eye %0d started slice %0d after slice %0d", e, g,
                                   pose_done[e]));
        end else if (g > pose_done[e]) begin
          note($sformatf("eye %0d slices %0d to %0d showed no first slot", e, pose_done[e], g - 1));
          for (int k = pose_done[e]; k <= g; k++) begin
            pose_taken[e][k] = pose_done[e];
          end
        end
        slice_pose(e, g + 1);
        pose_done[e] = g + 1;
      end
    end
  endfunction

  // released pixels and their beats in each compared slice, by global slice
  int slice_released[2][int];
  int slice_released_beats[2][int];

  // Compare every slice of frame f in slices s_lo to s_hi - 1 with the model
  // of the pose written for it.
  function automatic void check_slices(input int eye, input int frame, input int spf,
                                       input int s_lo, input int s_hi, input bit fill_allowed,
                                       input string fill_tag = "", input string release_tag = "");
    row_check_t result = '{default: 0};
    for (int s = s_lo; s < s_hi; s++) begin
      ref_eye_t cfg = slice_cfg(eye, frame * spf + s);
      int released_before = result.released;
      int beats_before = result.released_beats;
      compare_rows(eye, frame, cfg, cfg, 1'b0, s * SLICE_LINES, (s + 1) * SLICE_LINES, result);
      slice_released[eye][frame * spf + s] = result.released - released_before;
      slice_released_beats[eye][frame * spf + s] = result.released_beats - beats_before;
    end
    report_rows($sformatf("eye %0d frame %0d slices %0d to %0d against their poses", eye, frame,
                          s_lo, s_hi - 1), result, fill_allowed, fill_tag, release_tag);
  endfunction

  // Sum the released pixels, or their beats, of global slices g_lo to g_hi - 1.
  function automatic int released_over(input int eye, input int g_lo, input int g_hi,
                                       input bit beats = 1'b0);
    int count = 0;
    for (int g = g_lo; g < g_hi; g++) begin
      if (slice_released[eye].exists(g)) begin
        count += beats ? slice_released_beats[eye][g] : slice_released[eye][g];
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // zero underruns over consecutive slices with writeback traffic

  // Check the slices of frame f that lie in global slices g_lo to g_hi - 1.
  function automatic void window_check(input int eye, input int frame, input int spf,
                                       input int g_lo, input int g_hi,
                                       input bit fill_allowed = 1'b0,
                                       input string fill_tag = "",
                                       input string release_tag = "");
    int s_lo = (g_lo > frame * spf) ? g_lo - frame * spf : 0;
    int s_hi = (g_hi < (frame + 1) * spf) ? g_hi - frame * spf : spf;
    if (s_lo < s_hi) begin
      check_slices(eye, frame, spf, s_lo, s_hi, fill_allowed, fill_tag, release_tag);
    end
  endfunction

  // Count the texels and 64-byte lines that the bilinear taps of rows
  // row_lo to row_hi - 1 of a frame touch in one layer, each slice under
  // the pose written for it. A layer in mesh mode counts every channel.
  // Index 0 counts each texel or line once in the frame, index 1 once in
  // each slice, because neighbouring slices at different angles overlap.
  function automatic void touched_texels(input int eye, input int frame, input int spf,
                                         input int layer_index, input int row_lo,
                                         input int row_hi, output longint unsigned texels[2],
                                         output longint unsigned lines[2]);
    ref_eye_t cfg = slice_cfg(eye, frame * spf + row_lo / SLICE_LINES);
    int width = cfg.layer[layer_index].width;
    int height = cfg.layer[layer_index].height;
    int tiles = (width + 7) / 8;
    int channels = cfg.layer[layer_index].mesh_mode ? 3 : 1;
    bit texel_seen[2][];
    bit line_seen[2][];
    int texel_marks[$];
    int line_marks[$];
    for (int k = 0; k < 2; k++) begin
      texel_seen[k] = new[width * height];
      line_seen[k] = new[tiles * ((height + 1) / 2)];
      texels[k] = 0;
      lines[k] = 0;
    end
    for (int y = row_lo; y < row_hi; y++) begin

      // start a slice with its own pose and empty slice marks
      if (y % SLICE_LINES == 0) begin
        cfg = slice_cfg(eye, frame * spf + y / SLICE_LINES);
        foreach (texel_marks[m]) texel_seen[1][texel_marks[m]] = 1'b0;
        foreach (line_marks[m]) line_seen[1][line_marks[m]] = 1'b0;
        texel_marks.delete();
        line_marks.delete();
      end

      for (int x = 0; x < cfg.width; x++) begin
        if (!slr_ref_pkg::layer_covers(cfg, layer_index, x, y)) continue;
        for (int c = 0; c < channels; c++) begin
          bit border;
          int u;
          int v;
          int i0;
          int j0;
          int weight[4];
          slr_ref_pkg::sample_uv(cfg, layer_index, 2 * x + 1, 2 * y + 1, c, border, u, v);
          if (border) continue;
          slr_ref_pkg::bilinear_taps(u, v, i0, j0, weight);
          for (int t = 0; t < 4; t++) begin
            int i = i0 + t % 2;
            int j = j0 + t / 2;
            int texel = j * width + i;
            int line = (j / 2) * tiles + i / 8;
            if (i < 0 || i >= width || j < 0 || j >= height) continue;
            for (int k = 0; k < 2; k++) begin
              if (!texel_seen[k][texel]) begin
                texel_seen[k][texel] = 1'b1;
                texels[k]++;
                if (k == 1) texel_marks.push_back(texel);
              end
              if (!line_seen[k][line]) begin
                line_seen[k][line] = 1'b1;
                lines[k]++;
                if (k == 1) line_marks.push_back(line);
              end
            end
          end
        end
      end
    end
  endfunction

  // Count beats of underrun fill in rows row_lo to row_hi - 1 of a held frame.
  function automatic int held_fills(input int eye, input int frame, input int row_lo,
                                    input int row_hi);
    int width = env.active_cfg[eye].width;
    int count = 0;
    for (int y = row_lo; y < row_hi; y++) begin
      for (int x = 0; x < width; x += 2) begin
        int unsigned first;
        int unsigned second;
        if (!seen_pixel(eye, frame, y * width + x, first) ||
            !seen_pixel(eye, frame, y * width + x + 1, second)) begin
          return count;
        end
        if (first == env.underrun_color && second == env.underrun_color) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Find how many whole lines of a frame the sink holds.
  function automatic int held_lines(input int eye, input int frame);
    int unsigned word;
    int width = env.active_cfg[eye].width;
    int lines = 0;
    while (lines < env.active_cfg[eye].height &&
           seen_pixel(eye, frame, (lines + 1) * width - 1, word)) begin
      lines++;
    end
    return lines;
  endfunction

  // Print the fill beats of the frames held and of every measured slice,
  // and the released pixels of the slices compared with the model.
  function automatic void underrun_table(input int frame, input int spf, input int s_lo,
                                         input int s_hi);
    for (int e = 0; e < 2; e++) begin
      string text = "";
      string released_text = "";
      int height = env.active_cfg[e].height;
      int frames = (e == 0) ? sink0.frames_started : sink1.frames_started;
      for (int f = (frames > 3) ? frames - 3 : 0; f <= frames; f++) begin
        int lines = held_lines(e, f);
        int compared = 0;
        if (lines == 0) continue;
        text = {text, $sformatf(" frame %0d %0d", f, held_fills(e, f, 0, lines))};
        if (lines < height) begin
          text = {text, $sformatf(" (first %0d lines)", lines)};
        end

        // released pixels of the slices compared in this frame
        for (int s = 0; s < spf; s++) begin
          if (slice_released[e].exists(f * spf + s)) compared++;
        end
        if (compared == 0) continue;
        released_text = {released_text, $sformatf(" frame %0d %0d", f,
                                                  released_over(e, f * spf, (f + 1) * spf))};
        if (compared < spf) begin
          released_text = {released_text, $sformatf(" (%0d of %0d slices compared)", compared,
                                                    spf)};
        end
      end
      $display("target 1 eye %0d: underrun beats per frame:%s", e, text);
      $display("target 1 eye %0d: released pixels per frame:%s", e,
               (released_text == "") ? " no frame compared" : released_text);
      text = "";
      released_text = "";
      for (int s = s_lo; s < s_hi; s++) begin
        int g = frame * spf + s;
        text = {text, $sformatf(" %0d", held_fills(e, frame, s * SLICE_LINES,
                                                   (s + 1) * SLICE_LINES))};
        released_text = {released_text, slice_released[e].exists(g)
                         ? $sformatf(" %0d", slice_released[e][g]) : " -"};
      end
      $display("target 1 eye %0d: underrun beats per slice of frame %0d, slices %0d to %0d:%s",
               e, frame, s_lo, s_hi - 1, text);
      $display("target 1 eye %0d: released pixels per slice of frame %0d, slices %0d to %0d (- not compared):%s",
               e, frame, s_lo, s_hi - 1, released_text);
    end
  endfunction

  // Print the bytes before overfetch, as set by the densities and as
  // counted from the taps of the measured rows, beside the bytes read.
  function automatic void bandwidth_table(input int frame, input int spf, input int row_lo,
                                          input int row_hi, input longint unsigned display_bytes,
                                          input longint unsigned all_bytes);
    real frame_pixels = 2.0 * PANEL_SIZE * PANEL_SIZE * PANEL_HZ;
    real eye_density = t1_eye_step * t1_eye_step;
    real quad_density = t1_quad_step * t1_quad_step;
    real planned = 4.0 * (eye_density + 0.25 * quad_density);
    real pixels = 2.0 * real'(row_hi - row_lo) * real'(env.active_cfg[0].width);
    longint unsigned texels[2] = '{0, 0};
    longint unsigned lines[2] = '{0, 0};
    $display("target 1 load: %0.2f eye-buffer and %0.2f quad texels per output pixel, %0.2f bytes per output pixel before overfetch, %0.2f GB/s at 2 x %0d x %0d and %0.0f Hz (reference about 7 GB/s)",
             eye_density, quad_density, planned, planned * frame_pixels / 1.0e9, PANEL_SIZE,
             PANEL_SIZE, PANEL_HZ);
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < 2; l++) begin
        longint unsigned layer_texels[2];
        longint unsigned layer_lines[2];
        touched_texels(e, frame, spf, l, row_lo, row_hi, layer_texels, layer_lines);
        note($sformatf("eye %0d layer %0d, rows %0d to %0d of frame %0d: %0d texels and %0d lines touched, %0d and %0d counted per slice",
                       e, l, row_lo, row_hi - 1, frame, layer_texels[0], layer_lines[0],
                       layer_texels[1], layer_lines[1]));
        for (int k = 0; k < 2; k++) begin
          texels[k] += layer_texels[k];
          lines[k] += layer_lines[k];
        end
      end
    end
    $display("target 1: texel bytes before overfetch %0.2f per output pixel counted per slice, %0.2f GB/s at the full frame rate (%0.2f and %0.2f GB/s counted once in the frame)",
             4.0 * real'(texels[1]) / pixels, 4.0 * real'(texels[1]) / pixels * frame_pixels / 1.0e9,
             4.0 * real'(texels[0]) / pixels, 4.0 * real'(texels[0]) / pixels * frame_pixels / 1.0e9);
    $display("target 1: line bytes with tile overfetch only %0.2f per output pixel counted per slice, %0.2f GB/s at the full frame rate (%0.2f and %0.2f GB/s counted once in the frame)",
             64.0 * real'(lines[1]) / pixels, 64.0 * real'(lines[1]) / pixels * frame_pixels / 1.0e9,
             64.0 * real'(lines[0]) / pixels, 64.0 * real'(lines[0]) / pixels * frame_pixels / 1.0e9);
    $display("target 1: bytes read %0.2f per output pixel for the display contexts, %0.2f GB/s at the full frame rate, %0.2f and %0.2f GB/s with writeback",
             real'(display_bytes) / pixels, real'(display_bytes) / pixels * frame_pixels / 1.0e9,
             real'(all_bytes) / pixels, real'(all_bytes) / pixels * frame_pixels / 1.0e9);
  endfunction

  // The cold first frame is left out of the window, because the engine
  // starts it with an empty cache and the sink starts on its first beat.
  task automatic test_target1(input int width, input int height, input int slices,
                              input int jobs, input bit mesh_on = 1'b0,
                              input real shortfall = 0.0);
    int spf = height / SLICE_LINES;
    int g_lo = spf;
    int g_hi = spf + slices;
    int line_lo = g_lo * SLICE_LINES;
    int line_hi = g_hi * SLICE_LINES;
    int quad = quad_size(width);
    int quad_pitch = ((4 * quad + 63) / 64) * 64;
    int checked_frame[2] = '{-1, -1};
    bit window_open[2] = '{1'b0, 1'b0};
    bit window_done[2] = '{1'b0, 1'b0};
    longint unsigned open_cycle[2];
    longint unsigned close_cycle[2];
    int underruns_open[2];
    int underruns_close[2];
    longint unsigned bytes_open;
    longint unsigned bytes_display_open;
    longint unsigned bytes_close;
    longint unsigned bytes_display_close;
    longint unsigned bursts_open[BE_COUNT];
    longint unsigned bursts_close[BE_COUNT];
    longint unsigned window_cycles;
    real pixels;
    real bandwidth;
    int out_cap = T1_EYE_OUT_CAP;
    int eye_mshr_cap = T1_EYE_MSHR_CAP;
    int quad_out_cap = T1_QUAD_OUT_CAP;
    int quad_mshr_cap = T1_QUAD_MSHR_CAP;
    int eye_pitch = 4 * t1_eye_size;
    int row_lo = line_lo - spf * SLICE_LINES;
    int row_hi = (line_hi - line_lo < height) ? line_hi - spf * SLICE_LINES : height;
    localparam bit [7:0] SID_EYE = 8'h30;
    localparam bit [7:0] SID_QUAD = 8'h31;
    string base_mode = mesh_on ? "mesh" : "homography";
    watchdog_cycles = 64'(line_hi + 4 * SLICE_LINES) * LINE_CYCLES_120HZ * 3;
    void'($value$plusargs("T1_OUT_CAP=%d", out_cap));
    void'($value$plusargs("T1_MSHR_CAP=%d", eye_mshr_cap));
    void'($value$plusargs("T1_QUAD_OUT_CAP=%d", quad_out_cap));
    void'($value$plusargs("T1_QUAD_MSHR_CAP=%d", quad_mshr_cap));

    note($sformatf("target 1: %0dx%0d panels, slices 0 to %0d of frame 1 of each eye measured, base layer in %s mode",
                   width, height, slices - 1, base_mode));
    note($sformatf("target 1: eye buffer %0dx%0d at %0.4f texels per pixel step, quad at %0.4f",
                   t1_eye_size, t1_eye_size, t1_eye_step, t1_quad_step));
    panel_setup(width, height);
    env.bg_color(LEFT, pix_word(20, 40, 60));
    env.bg_color(RIGHT, pix_word(60, 40, 20));
    pose_run = 1;
    pose_width = width;
    pose_height = height;

    // fill the texel rows that the run samples
    for (int e = 0; e < 2; e++) begin
      int band_lo;
      int band_hi;
      sampled_band(width, height, height, 10.0, t1_eye_size, t1_eye_step, band_lo, band_hi);
      env.fill_texture(RGB10A2, eye_tex(e) + longint'(band_lo) * eye_pitch, eye_pitch,
                       t1_eye_size, band_hi - band_lo + 1, 0);
      env.fill_texture(RGBA8, quad_tex(e), quad_pitch, quad, quad, 1);
      note($sformatf("eye %0d: texel rows %0d to %0d of the eye buffer filled, quad %0dx%0d", e,
                     band_lo, band_hi, quad, quad));
    end

    // open the contexts in the reference configuration
    ctx_open(0, .weight(1), .ways(T1_EYE_WAYS), .sid(SID_EYE), .prot(NONSECURE),
             .out_cap(out_cap), .mshr_cap(eye_mshr_cap));
    ctx_open(1, .weight(1), .ways(T1_QUAD_WAYS), .sid(SID_QUAD), .prot(NONSECURE),
             .out_cap(quad_out_cap), .mshr_cap(quad_mshr_cap));
    env.reg_write(env.gaddr(G_BE_MSHR_MAX), T1_BE_MSHR_MAX);
    be_ways = T1_BE_WAYS;
    be_caps = T1_BE_MSHR_CAP;
    be_read_caps = T1_BE_OUT_CAP;
    note($sformatf("reference configuration: ctx 0 ways %08b MSHR_CAP %0d OUT_CAP %0d, ctx 1 ways %08b MSHR_CAP %0d OUT_CAP %0d, ctx 4 to 6 ways %08b MSHR_CAP %0d OUT_CAP %0d, BE_MSHR_MAX %0d",
                   T1_EYE_WAYS, eye_mshr_cap, out_cap, T1_QUAD_WAYS, quad_mshr_cap,
                   quad_out_cap, T1_BE_WAYS, T1_BE_MSHR_CAP, T1_BE_OUT_CAP, T1_BE_MSHR_MAX));
    eye_sid = '{SID_EYE, SID_EYE};
    for (int e = 0; e < 2; e++) begin
      if (mesh_on) begin
        reference_barrel(perf_mesh(e), width, height);
      end
      layer_bind(0, .eye(eye_e'(e)), .layer(0), .fmt(RGB10A2), .base(eye_tex(e)),
                 .pitch(eye_pitch), .w(t1_eye_size), .h(t1_eye_size),
                 .mesh(mesh_on ? perf_mesh(e) : 0), .warp(mesh_on ? MESH : WARP_AUTO),
                 .border(32'hFF10_2030));
      layer_bind(1, .eye(eye_e'(e)), .layer(1), .fmt(RGBA8), .base(quad_tex(e)),
                 .pitch(quad_pitch), .w(quad), .h(quad), .border(32'h0000_0000));
      slice_pose(e, 0);
    end
    if (jobs > 0) begin
      be_open(jobs, 4, 2'b11);
    end else begin
      note("writeback contexts left closed, so this run does not meet the conditions of target 1");
    end
    sink_timing_lines(width);

    // run, writing each slice's pose once the slice before it starts
    pose_seen = '{0, 0};
    pose_done = '{0, 0};
    lead_row_lo = '{line_lo, line_lo};
    lead_row_hi = '{line_hi, line_hi};
    foreach (ar_bytes_of_sid[s]) begin
      ar_bytes_of_sid[s] = 0;
    end
    sid_count_on = 1'b1;
    probe_on = 1'b1;
    lead_on = 1'b1;
    limiter_clear();
    part_clear();
    limiter_frame = 1;
    limiter_row_lo = row_lo;
    limiter_row_hi = row_hi;
    limiter_quad_lo = height / 4;
    limiter_quad_hi = (3 * height / 4 < row_hi) ? 3 * height / 4 : row_hi;
    limiter_on = 1'b1;
    run_frames(0);
    while (!(window_done[0] && window_done[1])) begin
      @(posedge clk);
      pose_follow(spf);
      for (int e = 0; e < 2; e++) begin
        int frame_now = (e == 0) ? sink0.frames_started : sink1.frames_started;
        int line_now = (e == 0) ? sink0.line : sink1.line;
        int scan = frame_now * height + line_now;
        int beats = (e == 0) ? sink0.underrun_beats : sink1.underrun_beats;
        if (!window_open[e] && scan >= line_lo) begin
          window_open[e] = 1'b1;
          open_cycle[e] = cycle;
          underruns_open[e] = beats;
          note($sformatf("eye %0d window opens at line %0d, %0d fill beats before it", e, scan,
                         beats));
          if (e == 0) begin
            bytes_open = ar_bytes_all();
            bytes_display_open = ar_bytes_of_sid[SID_EYE] + ar_bytes_of_sid[SID_QUAD];
            be_bursts(bursts_open);
          end
        end
        if (window_open[e] && !window_done[e] && scan >= line_hi) begin
          window_done[e] = 1'b1;
          close_cycle[e] = cycle;
          underruns_close[e] = beats;
          note($sformatf("eye %0d window closes at line %0d", e, scan));
          if (e == 0) begin
            bytes_close = ar_bytes_all();
            bytes_display_close = ar_bytes_of_sid[SID_EYE] + ar_bytes_of_sid[SID_QUAD];
            be_bursts(bursts_close);
          end
        end

        // check each frame of the window once it is complete
        if (frames_of(e) > checked_frame[e] + 1) begin
          checked_frame[e]++;
          window_check(e, checked_frame[e], spf, g_lo, g_hi, shortfall > 0.0, "underrun",
                       "released");
        end
      end
    end
    // The slice probe stays on for a shortfall frame, because the poses follow its slice starts.
    probe_on = (shortfall > 0.0);
    lead_on = 1'b0;
    limiter_on = 1'b0;

    // slow the reads down for the next frame
    if (shortfall > 0.0) begin
      t1_throttle(shortfall, close_cycle[0] - open_cycle[0],
                  bytes_display_close - bytes_display_open,
                  (bytes_close - bytes_open) - (bytes_display_close - bytes_display_open),
                  (underruns_close[0] - underruns_open[0]) + (underruns_close[1] - underruns_open[1]),
                  (line_hi - line_lo) * width);
    end else begin
      sid_count_on = 1'b0;
    end

    // check the slices of a frame still arriving
    for (int e = 0; e < 2; e++) begin
      window_check(e, checked_frame[e] + 1, spf, g_lo, g_hi, shortfall > 0.0, "underrun",
                   "released");
    end

    // figures of the window
    window_cycles = close_cycle[0] - open_cycle[0];
    pixels = 2.0 * real'(line_hi - line_lo) * real'(width);
    bandwidth = real'(bytes_close - bytes_open) / real'(window_cycles) * CLOCK_HZ / 1.0e9;
    for (int e = 0; e < 2; e++) begin
      int underruns = underruns_close[e] - underruns_open[e];
      env.checks_done++;
      $display("target 1 eye %0d: %0d underrun beats over %0d slices (bound 0), %0d in the cold frame before them",
               e, underruns, slices, underruns_open[e]);
      $display("target 1 eye %0d: %0d released pixels in %0d beats over %0d slices (bound 0)", e,
               released_over(e, g_lo, g_hi), released_over(e, g_lo, g_hi, 1'b1), slices);
      $display("target 1 eye %0d: smallest lead %0.2f lines of rows at the line FIFO over the scan line, %0d rows (no bound stated; the lead floor is 2)",
               e, lead_min[e], lead_samples[e]);
      if (underruns != 0 && shortfall == 0.0) begin
        env.target_miss("underrun", $sformatf("eye %0d: %0d underrun beats over %0d slices", e,
                                              underruns, slices));
      end
      if (lead_samples[e] == 0) begin
        env.check_fail($sformatf("eye %0d: no lead sample in the window", e));
      end
    end
    $display("target 1: read bandwidth %0.2f GB/s over %0d cycles (no bound stated)", bandwidth,
             window_cycles);
    $display("target 1: read bytes per output pixel %0.2f for the display contexts, %0.2f with writeback (no bound stated)",
             real'(bytes_display_close - bytes_display_open) / pixels,
             real'(bytes_close - bytes_open) / pixels);
    underrun_table(1, spf, row_lo / SLICE_LINES, row_hi / SLICE_LINES);

    // print where the lookup and the reads wait
    limiter_report(REGION_FRAME, '{0, 1, 4, 5, 6});
    limiter_report(REGION_QUAD, '{0, 1, 4, 5, 6});
    part_report(REGION_FRAME, '{0, 1, 4, 5, 6});
    part_report(REGION_QUAD, '{0, 1, 4, 5, 6});
    budget_report(REGION_FRAME);
    budget_report(REGION_QUAD);
    note("counting the texels that the measured rows touch");
    bandwidth_table(1, spf, row_lo, row_hi, bytes_display_close - bytes_display_open,
                    bytes_close - bytes_open);
    for (int i = 0; i < BE_COUNT; i++) begin
      note($sformatf("writeback ctx %0d (weight %0d): %0d write bursts in the window", BE_FIRST + i,
                     be_weight(i), bursts_close[i] - bursts_open[i]));
      note($sformatf("writeback ctx %0d at the window end: capture ready %0b, runnable %0b, can issue %0b, deficit %0d, credits used %0d, staging used %0d, retry buffer %0d, way blocked %0b, MSHRs %0d",
                     BE_FIRST + i, u_dut.u_sched.cap_ready[BE_FIRST+i],
                     u_dut.u_sched.u_drr.o_runnable[BE_FIRST+i],
                     u_dut.u_sched.u_drr.o_can_issue[BE_FIRST+i],
                     u_dut.u_sched.u_drr.deficit_r[BE_FIRST+i],
                     u_dut.u_sched.u_drr.be_used_r[BE_FIRST+i],
                     u_dut.u_sched.u_drr.stage_used_r[BE_FIRST+i],
                     u_dut.u_tcache.retry_count_r[BE_FIRST+i], u_dut.u_tcache.way_blocked[BE_FIRST+i],
                     probe_mshr_count[BE_FIRST+i]));
      env.checks_done++;
      if (jobs > 0 && bursts_close[i] == bursts_open[i]) begin
        env.target_miss("wb_idle", $sformatf("writeback ctx %0d wrote nothing in the window",
                                             BE_FIRST + i));
      end
    end
    if (pose_errors != 0) begin
      env.check_fail($sformatf("%0d slices took no pose of their own", pose_errors));
    end
    if (jobs > 0) begin
      be_check_busy(jobs, "at the end of the window");
    end else begin
      env.check_fail("writeback contexts were left closed");
    end
    if (shortfall > 0.0) begin
      t1_shortfall_frame(width, height, spf, jobs);
    end
  endtask

  // ---------------------------------------------------------------------------
  // a frame with reads slower than the load needs

  real t1_planned_shortfall = 0.0;
  real t1_need_rate = 0.0;
  int  t1_read_rate = 0;

  // Take the bytes the load needs per cycle from the unthrottled window and
  // limit the read data to a fraction of it. The need is the window's read
  // bytes, so it is too small by the bytes of row pairs that were skipped,
  // and the shortfall made is then larger than the one printed.
  function automatic void t1_throttle(input real shortfall, input longint unsigned cycles,
                                      input longint unsigned display_bytes,
                                      input longint unsigned other_bytes, input int filled,
                                      input int beats);
    real rate;
    t1_need_rate = real'(display_bytes + other_bytes) / real'(cycles);
    rate = (1.0 - shortfall) * t1_need_rate;
    t1_read_rate = int'(rate / 32.0 * 256.0);
    t1_planned_shortfall = 1.0 - real'(t1_read_rate) * 32.0 / 256.0 / t1_need_rate;
    mem.set_read_rate(t1_read_rate);
    $display("shortfall: the load read %0.2f bytes per cycle (%0.2f GB/s) over %0d cycles of frame 1, display %0.2f and writeback %0.2f, with %0d of %0d beats filled",
             t1_need_rate, t1_need_rate * CLOCK_HZ / 1.0e9, cycles,
             real'(display_bytes) / real'(cycles), real'(other_bytes) / real'(cycles), filled,
             beats);
    $display("shortfall: reads limited to %0d beats per 256 cycles (%0.2f bytes per cycle), a shortfall of %0.2f%%",
             t1_read_rate, real'(t1_read_rate) * 32.0 / 256.0, 100.0 * t1_planned_shortfall);
  endfunction

  // Run the next frame of both eyes at the limited read rate and bound its
  // filled beats by twice the shortfall's share of an eye's beats. A beat
  // with a released pixel is lost as a filled one is, so it counts toward
  // the bound too.
  task automatic t1_shortfall_frame(input int width, input int height, input int spf,
                                    input int jobs);
    int frame = 2;
    int beats = width / 2 * height;
    int bound = int'(2.0 * t1_planned_shortfall * real'(beats));
    int underruns_open[2];
    int checked[2] = '{0, 0};
    bit done[2] = '{1'b0, 1'b0};
    longint unsigned open_cycle;
    longint unsigned r_open;
    longint unsigned bytes_open;
    note($sformatf("shortfall: frame %0d of each eye runs at %0d beats per 256 cycles", frame,
                   t1_read_rate));

    // wait for the frame to start on both outputs
    while (sink0.frames_started < frame || sink1.frames_started < frame) begin
      @(posedge clk);
      pose_follow(spf);
    end
    underruns_open[0] = int'(sink0.underrun_beats);
    underruns_open[1] = int'(sink1.underrun_beats);
    open_cycle = cycle;
    r_open = mem.bytes_read;
    bytes_open = ar_bytes_all();

    // follow the poses until both outputs finish it
    while (!(done[0] && done[1])) begin
      @(posedge clk);
      pose_follow(spf);
      for (int e = 0; e < 2; e++) begin
        if (!done[e] && frames_of(e) > frame) begin
          done[e] = 1'b1;
          note($sformatf("shortfall: eye %0d frame %0d complete", e, frame));
        end
      end
    end
    sid_count_on = 1'b0;

    // figures and bound
    $display("shortfall: %0.2f read bytes per cycle delivered and %0.2f requested over %0d cycles, %0.2f%% under the need of %0.2f",
             real'(mem.bytes_read - r_open) / real'(cycle - open_cycle),
             real'(ar_bytes_all() - bytes_open) / real'(cycle - open_cycle), cycle - open_cycle,
             100.0 * (1.0 - real'(mem.bytes_read - r_open) / real'(cycle - open_cycle) / t1_need_rate),
             t1_need_rate);
    for (int e = 0; e < 2; e++) begin
      int filled = int'((e == 0) ? sink0.underrun_beats : sink1.underrun_beats) - underruns_open[e];
      int released;
      int released_beats;
      check_slices(e, frame, spf, 0, spf, 1'b1);
      released = released_over(e, frame * spf, (frame + 1) * spf);
      released_beats = released_over(e, frame * spf, (frame + 1) * spf, 1'b1);
      env.checks_done++;
      $display("shortfall eye %0d: %0d of %0d beats of frame %0d filled (%0.2f%%), bound %0d (twice the shortfall of %0.2f%%)",
               e, filled, beats, frame, 100.0 * real'(filled) / real'(beats), bound,
               100.0 * t1_planned_shortfall);
      $display("shortfall eye %0d: %0d released pixels in %0d beats of frame %0d, %0d beats lost with the filled ones (bound %0d)",
               e, released, released_beats, frame, filled + released_beats, bound);
      if (filled > bound) begin
        env.target_miss("underrun", $sformatf("eye %0d: %0d filled beats at a read shortfall of %0.2f%%, bound %0d",
                                              e, filled, 100.0 * t1_planned_shortfall, bound));
      end
      if (released_beats != 0 && filled + released_beats > bound) begin
        env.target_miss("released", $sformatf("eye %0d: %0d filled beats and %0d beats with released pixels at a read shortfall of %0.2f%%, bound %0d",
                                              e, filled, released_beats,
                                              100.0 * t1_planned_shortfall, bound));
      end
    end
    probe_on = 1'b0;
    underrun_table(frame, spf, 0, spf);
    be_check_busy(jobs, "at the end of the slow frame");
  endtask

  // ---------------------------------------------------------------------------
  // first-pixel latency of every warm slice with a pose per slice

  task automatic test_latency_pose(input bit mesh_on = 1'b0);
    localparam int FRAMES = 6;
    localparam int SPF = 64 / SLICE_LINES;
    int worst[2] = '{-1, -1};
    int worst_reads[2] = '{0, 0};
    int measured = 0;
    int quiet = 0;
    int checked_frame[2] = '{0, 0};
    watchdog_cycles = 400_000;

    // two eyes, each sampling a 48 x 48 texel area of its own 64 x 64 texture
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, 256, 64, 64, 0);
    env.fill_texture(RGBA8, TEX1, 256, 64, 64, 2);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h10), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h11), .prot(NONSECURE));
    if (mesh_on) begin
      reference_barrel(perf_mesh(0), 64, 64);
      reference_barrel(perf_mesh(1), 64, 64);
    end
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(256), .w(64), .h(64),
               .mesh(mesh_on ? perf_mesh(0) : 0), .warp(mesh_on ? MESH : WARP_AUTO));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(256), .w(64), .h(64),
               .mesh(mesh_on ? perf_mesh(1) : 0), .warp(mesh_on ? MESH : WARP_AUTO));
    eye_sid[0] = 8'h10;
    eye_sid[1] = 8'h11;
    pose_run = 2;
    slice_pose(0, 0);
    slice_pose(1, 0);

    // run, writing each slice's pose once the slice before it starts
    pose_seen = '{0, 0};
    pose_done = '{0, 0};
    probe_on = 1'b1;
    run_frames(0);
    while (frames_of(0) < FRAMES || frames_of(1) < FRAMES) begin
      @(posedge clk);
      pose_follow(SPF);
      for (int e = 0; e < 2; e++) begin
        if (frames_of(e) > checked_frame[e] + 1 && checked_frame[e] + 1 < FRAMES) begin
          checked_frame[e]++;
          check_slices(e, checked_frame[e], SPF, 0, SPF, 1'b0);
        end
      end
    end
    probe_on = 1'b0;

    // take the worst case over every slice after the first frame
    foreach (slice_results[i]) begin
      int e = slice_results[i].eye;
      if (slice_results[i].frame >= 1 && slice_results[i].frame < FRAMES) begin
        measured++;
        if (slice_results[i].reads == 0) begin
          quiet++;
        end
        if (slice_results[i].cycles > worst[e]) begin
          worst[e] = slice_results[i].cycles;
          worst_reads[e] = slice_results[i].reads;
        end
      end
    end
    env.checks_done++;
    if (measured != 2 * (FRAMES - 1) * SPF) begin
      env.check_fail($sformatf("%0d slices measured, expected %0d", measured,
                               2 * (FRAMES - 1) * SPF));
    end
    if (pose_errors != 0) begin
      env.check_fail($sformatf("%0d slices took no pose of their own", pose_errors));
    end
    note($sformatf("%0d of %0d measured slices read no memory while they were timed", quiet,
                   measured));
    for (int e = 0; e < 2; e++) begin
      $display("first-pixel latency with a pose per slice, eye %0d: worst %0d cycles over %0d slices (target %0d), %0d reads meanwhile",
               e, worst[e], (FRAMES - 1) * SPF, LATENCY_TARGET, worst_reads[e]);
      if (worst[e] > LATENCY_TARGET) begin
        env.check_fail($sformatf("eye %0d first-pixel latency %0d cycles exceeds the target of %0d",
                                 e, worst[e], LATENCY_TARGET));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // best-effort shares and offenders

  localparam int BE_WINDOW = 200_000;
  localparam int BE_PANEL = 128;
  localparam int BE_JOBS = 48;
  localparam int OFFENDER_NONE = 0;
  localparam int OFFENDER_DECERR = 1;
  localparam int OFFENDER_THRASH = 2;
  localparam int unsigned OFFENDER_FILL = 32'hFF20_80C0;
  localparam bit [7:0] OFFENDER_SID = 8'h53;
  localparam longint unsigned ERR_TEX_BYTES = 256 * 65;
  localparam int OFFENDER_LINES_KEPT = 2 * 16 * 16;
  localparam int BE_STEP = 2000;

  // offender reads outside its DECERR range
  longint unsigned offender_reads_outside = 0;

  // jobs each best-effort context completed in the last window
  int be_jobs_done[BE_COUNT];

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && aruser == OFFENDER_SID &&
        (araddr < ERR_TEX || araddr >= ERR_TEX + ERR_TEX_BYTES)) begin
      offender_reads_outside++;
    end
  end

  // Count the cache lines that one frame of a display layer touches inside
  // a rectangle, from the bilinear taps of every pixel centre.
  function automatic int be_layer_lines(input ref_layer_t layer, input int x0, input int y0,
                                        input int x1, input int y1);
    bit lines[longint];
    for (int y = y0; y < y1; y++) begin
      for (int x = x0; x < x1; x++) begin
        real px = real'(x) + 0.5;
        real py = real'(y) + 0.5;
        real hx = layer.h[0] / 16777216.0 * px + layer.h[1] / 16777216.0 * py +
                  layer.h[2] / 65536.0;
        real hy = layer.h[3] / 16777216.0 * px + layer.h[4] / 16777216.0 * py +
                  layer.h[5] / 65536.0;
        real hw = layer.h[6] / 1099511627776.0 * px + layer.h[7] / 1099511627776.0 * py +
                  layer.h[8] / 16777216.0;
        int i0 = $floor(hx / hw - 0.5);
        int j0 = $floor(hy / hw - 0.5);
        for (int t = 0; t < 4; t++) begin
          int i = i0 + t % 2;
          int j = j0 + t / 2;
          if (i >= 0 && i < layer.width && j >= 0 && j < layer.height) begin
            lines[(longint'(j >> 1) << 20) | longint'(i >> 3)] = 1'b1;
          end
        end
      end
    end
    return lines.num();
  endfunction

  int wr_owed_sid[256];
  int wr_owed_max[256];
  int wr_sid_of_id[16][$];

  // What holds each writeback context in the window, counted per cycle
  typedef enum int {
    BE_TURN,
    BE_TURN_CREDITS,
    BE_TURN_STAGING,
    BE_GROUPS,
    BE_CREDITS_OUT,
    BE_STAGING_OUT,
    BE_PASSES,
    BE_READ_CAP,
    BE_READ_BUCKET,
    BE_READ_ID,
    BE_MSHR_CAP,
    BE_WRITE_CAP,
    BE_KINDS
  } be_limit_e;

  bit              be_limit_on = 1'b0;
  longint unsigned be_limit[BE_COUNT][BE_KINDS];
  longint unsigned be_walker_cycles;
  longint unsigned be_walker_display;
  longint unsigned be_walker_idle;
  longint unsigned be_walker_held;

  always @(posedge clk) begin
    if (rst_n && be_limit_on) begin
      be_walker_cycles++;
      if (u_dut.u_sched.gen && !u_dut.u_sched.gen_be) begin
        be_walker_display++;
      end
      if (!u_dut.u_sched.gen) begin
        be_walker_idle++;
        if (!u_dut.u_sched.adv) begin
          be_walker_held++;
        end
      end
      for (int i = 0; i < BE_COUNT; i++) begin
        int c;
        bit turn;
        c = BE_FIRST + i;
        turn = (int'(u_dut.u_sched.u_drr.rr_ptr_r) == c) && u_dut.u_sched.u_drr.be_ok[c];
        if (turn) begin
          be_limit[i][BE_TURN]++;
          if (!u_dut.u_sched.u_drr.credit_ok[c]) be_limit[i][BE_TURN_CREDITS]++;
          if (!u_dut.u_sched.u_drr.stage_ok[c]) be_limit[i][BE_TURN_STAGING]++;
        end
        if (u_dut.u_sched.gen && u_dut.u_sched.gen_be && int'(u_dut.u_sched.gen_ctx) == c) begin
          be_limit[i][BE_GROUPS]++;
        end
        if (!u_dut.u_sched.u_drr.credit_ok[c]) be_limit[i][BE_CREDITS_OUT]++;
        if (!u_dut.u_sched.u_drr.stage_ok[c]) be_limit[i][BE_STAGING_OUT]++;
        if (u_dut.u_sched.i_be_pass_valid && int'(u_dut.u_sched.i_be_pass_ctx) == c) begin
          be_limit[i][BE_PASSES]++;
        end
        if (probe_rd_queued[c]) begin
          case (read_kind(c))
            READ_CAP: be_limit[i][BE_READ_CAP]++;
            READ_BUCKET: be_limit[i][BE_READ_BUCKET]++;
            READ_ID: be_limit[i][BE_READ_ID]++;
            default: ;
          endcase
        end
        if (int'(probe_mshr_count[c]) >= be_caps) be_limit[i][BE_MSHR_CAP]++;
        if (wr_owed_sid[be_sid(i)] >= 64) be_limit[i][BE_WRITE_CAP]++;
      end
    end
  end

  function automatic void be_limit_clear();
    foreach (be_limit[i, k]) be_limit[i][k] = 0;
    be_walker_cycles = 0;
    be_walker_display = 0;
    be_walker_idle = 0;
    be_walker_held = 0;
  endfunction

  function automatic void be_limit_report(input string name);
    real cycles = (be_walker_cycles == 0) ? 1.0 : real'(be_walker_cycles);
    $display("%s: walker generates display groups in %0.4f of the cycles, none in %0.4f (%0.4f with the issue queue full)",
             name, real'(be_walker_display) / cycles, real'(be_walker_idle) / cycles,
             real'(be_walker_held) / cycles);
    for (int i = 0; i < BE_COUNT; i++) begin
      $display("%s: ctx %0d turn %0.4f (out of credits %0.4f, staging %0.4f), groups %0.4f, passes %0.4f, credits out %0.4f, staging out %0.4f",
               name, BE_FIRST + i, real'(be_limit[i][BE_TURN]) / cycles,
               real'(be_limit[i][BE_TURN_CREDITS]) / cycles,
               real'(be_limit[i][BE_TURN_STAGING]) / cycles,
               real'(be_limit[i][BE_GROUPS]) / cycles, real'(be_limit[i][BE_PASSES]) / cycles,
               real'(be_limit[i][BE_CREDITS_OUT]) / cycles,
               real'(be_limit[i][BE_STAGING_OUT]) / cycles);
      $display("%s: ctx %0d head read held by its outstanding cap %0.4f, bucket %0.4f, IDs %0.4f, MSHR cap reached %0.4f, write cap reached %0.4f",
               name, BE_FIRST + i, real'(be_limit[i][BE_READ_CAP]) / cycles,
               real'(be_limit[i][BE_READ_BUCKET]) / cycles,
               real'(be_limit[i][BE_READ_ID]) / cycles, real'(be_limit[i][BE_MSHR_CAP]) / cycles,
               real'(be_limit[i][BE_WRITE_CAP]) / cycles);
    end
  endfunction

  // Run one best-effort phase: display on both eyes, writeback contexts at
  // weights 1:2:4 and the offender, then count write bursts over the window.
  task automatic be_phase(input int offender, output longint unsigned bursts[BE_COUNT],
                          output int underruns, input bit [1:0] be_eyes = 2'b11);
    hmat_t h;
    ref_eye_t cfg;
    int unsigned exp_pix[];
    bit exp_prot[];
    longint unsigned start_bursts[BE_COUNT];
    longint unsigned end_bursts[BE_COUNT];
    longint unsigned start;
    int start_underruns;
    int resets = 0;
    logic [31:0] status;
    longint unsigned start_reads;
    longint unsigned last_reads;
    longint unsigned start_outside;
    longint unsigned start_bytes;
    int start_frames;
    int quiet_steps = 0;
    int longest_quiet = 0;
    int start_jobs[BE_COUNT];
    int wrong_codes = 0;
    longint unsigned last_reset = 0;
    longint unsigned longest_reopen = 0;
    logic [31:0] code;
    logic [31:0] cons;
    string name = (offender == OFFENDER_DECERR) ? "DECERR offender" :
                  (offender == OFFENDER_THRASH) ? "thrashing offender" : "no offender";

    note($sformatf("best-effort phase with %s", name));
    panel_setup(BE_PANEL, BE_PANEL);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.bg_color(RIGHT, pix_word(120, 80, 40));
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .sid(8'h50), .prot(NONSECURE));
    for (int e = 0; e < 2; e++) begin
      layer_bind(0, .eye(eye_e'(e)), .layer(0), .fmt(RGBA8), .base(BASE_TEX), .pitch(640),
                 .w(160), .h(160));
      make_homography(h, e == 0 ? 5.0 : -5.0, 1.0, 64.0, 64.0, 80.0, 80.0);
      pose_write(.eye(eye_e'(e)), .h(h));
    end

    // the offender owns layer 1 of eye 1
    if (offender == OFFENDER_DECERR) begin
      ctx_open(3, .weight(1), .ways(8'b0011_0000), .sid(8'h53), .prot(NONSECURE),
               .fill(OFFENDER_FILL));
      layer_bind(3, .eye(RIGHT), .layer(1), .fmt(RGBA8), .base(ERR_TEX), .pitch(256), .w(64),
                 .h(64));
      make_homography(h, 0.0, 1.0, 64.0, 64.0, 32.0, 32.0);
      pose_write(.eye(RIGHT), .h(h), .layer(1), .x0(32), .y0(32), .x1(96), .y1(96));
    end else if (offender == OFFENDER_THRASH) begin
      ctx_open(3, .weight(1), .ways(8'b0011_0000), .sid(8'h53), .prot(NONSECURE));
      layer_bind(3, .eye(RIGHT), .layer(1), .fmt(RGBA8), .base(THRASH_TEX), .pitch(2048),
                 .w(512), .h(512));
      make_homography(h, 3.0, 8.0, 64.0, 64.0, 256.0, 256.0);
      pose_write(.eye(RIGHT), .h(h), .layer(1), .x0(48), .y0(48), .x1(80), .y1(80));
    end
    be_open(BE_JOBS, 6, be_eyes);

    // run the cold frame, then the window
    sink_timing_hz(120);
    run_frames(1);
    start = cycle;
    be_bursts(start_bursts);
    start_underruns = sink0.underrun_beats + sink1.underrun_beats;
    sid_count_on = 1'b1;
    be_limit_clear();
    be_limit_on = 1'b1;
    start_bytes = ar_bytes_of_sid[OFFENDER_SID];
    start_reads = mem.reads_of_user[OFFENDER_SID];
    start_outside = offender_reads_outside;
    start_frames = frames_of(1);
    last_reads = start_reads;
    for (int i = 0; i < BE_COUNT; i++) begin
      reg_read(env.caddr(BE_FIRST + i, C_RING_CONS), cons);
      start_jobs[i] = int'(cons[15:0]);
    end
    while (cycle - start < BE_WINDOW) begin
      wait_cycles(BE_STEP);

      // track the longest stretch without an offender read
      if (mem.reads_of_user[OFFENDER_SID] != last_reads) begin
        last_reads = mem.reads_of_user[OFFENDER_SID];
        quiet_steps = 0;
      end else begin
        quiet_steps++;
        if (quiet_steps > longest_quiet) begin
          longest_quiet = quiet_steps;
        end
      end

      // Reset the DECERR offender whenever it halts, so it reads again and
      // takes DECERR on every read through the window.
      // Each halt must come from DECERR, and each reset must be followed
      // by another halt, so the offender stays one through the window.
      if (offender == OFFENDER_DECERR) begin
        reg_read(env.caddr(3, C_STATUS), status);
        if (status[1] && !status[2]) begin
          reg_read(env.caddr(3, C_FAULT_CODE), code);
          if (code[3:0] != 4'(FAULT_RD_DECERR)) begin
            wrong_codes++;
          end
          if (resets > 0 && cycle - last_reset > longest_reopen) begin
            longest_reopen = cycle - last_reset;
          end
          env.reg_write(env.caddr(3, C_RESET), 32'h1);
          resets++;
          last_reset = cycle;
        end
      end
    end
    if (offender == OFFENDER_DECERR && resets > 0 && cycle - last_reset > longest_reopen) begin
      longest_reopen = cycle - last_reset;
    end
    for (int i = 0; i < BE_COUNT; i++) begin
      reg_read(env.caddr(BE_FIRST + i, C_RING_CONS), cons);
      be_jobs_done[i] = (int'(cons[15:0]) - start_jobs[i]) & 16'hFFFF;
    end
    be_bursts(end_bursts);
    sid_count_on = 1'b0;
    be_limit_on = 1'b0;
    be_limit_report(name);
    for (int i = 0; i < BE_COUNT; i++) begin
      bursts[i] = end_bursts[i] - start_bursts[i];
    end
    underruns = sink0.underrun_beats + sink1.underrun_beats - start_underruns;
    note($sformatf("%s: window of %0d cycles, %0d underrun beats, write bursts %0d %0d %0d, jobs done %0d %0d %0d",
                   name, cycle - start, underruns, bursts[0], bursts[1], bursts[2],
                   be_jobs_done[0], be_jobs_done[1], be_jobs_done[2]));
    be_check_busy(BE_JOBS, "at the end of the window");

    // the offender must read through the whole window
    if (offender != OFFENDER_NONE) begin
      longint unsigned reads = mem.reads_of_user[OFFENDER_SID] - start_reads;
      int frames = frames_of(1) - start_frames;
      int frame_cycles = (frames == 0) ? BE_WINDOW : BE_WINDOW / frames;
      int quiet_bound = frame_cycles + 2 * BE_STEP;
      note($sformatf("offender: %0d read bursts over %0d frames of eye 1, longest stretch without a read %0d cycles (bound %0d)",
                     reads, frames, longest_quiet * BE_STEP, quiet_bound));
      env.checks_done++;
      if (reads == 0) begin
        env.check_fail("the offender read nothing in the window");
      end
      if (longest_quiet * BE_STEP > quiet_bound) begin
        env.check_fail($sformatf("the offender read nothing for %0d cycles, more than a frame",
                                 longest_quiet * BE_STEP));
      end
    end
    if (offender == OFFENDER_DECERR) begin
      int frames = frames_of(1) - start_frames;
      longint unsigned reopen_bound = ((frames == 0) ? BE_WINDOW : BE_WINDOW / frames) + 2 * BE_STEP;
      note($sformatf("offender reset %0d times after a halt, %0d reads outside its DECERR range",
                     resets, offender_reads_outside - start_outside));
      note($sformatf("offender: longest time from a reset to its next halt %0d cycles (bound %0d), %0d halts not DECERR",
                     longest_reopen, reopen_bound, wrong_codes));
      env.checks_done++;
      if (resets == 0) begin
        env.check_fail("the DECERR offender never halted");
      end
      if (resets < 2) begin
        env.check_fail($sformatf("the DECERR offender halted %0d times, so no reset was followed by a halt",
                                 resets));
      end
      if (longest_reopen > reopen_bound) begin
        env.check_fail($sformatf("the DECERR offender ran %0d cycles after a reset without halting again",
                                 longest_reopen));
      end
      if (wrong_codes != 0) begin
        env.check_fail($sformatf("%0d halts of the offender were not read DECERR", wrong_codes));
      end
      if (offender_reads_outside != start_outside) begin
        env.check_fail("the DECERR offender read outside its DECERR range");
      end
    end

    // A thrashing offender touches more lines each frame than its two ways
    // hold, so every frame must read at least the excess again.
    if (offender == OFFENDER_THRASH) begin
      longint unsigned bytes = ar_bytes_of_sid[OFFENDER_SID] - start_bytes;
      int lines = be_layer_lines(env.active_cfg[1].layer[1], 48, 48, 80, 80);
      int frames = frames_of(1) - start_frames;
      longint unsigned floor_bytes = (frames < 2) ? 0 :
                                     longint'(frames - 1) * 64 * (lines - OFFENDER_LINES_KEPT);
      note($sformatf("thrashing offender: %0d lines per frame against %0d it can keep, %0d bytes read over %0d frames (floor %0d)",
                     lines, OFFENDER_LINES_KEPT, bytes, frames, floor_bytes));
      env.checks_done++;
      if (frames < 2) begin
        env.check_fail($sformatf("eye 1 completed %0d frames in the window", frames));
      end else if (lines <= OFFENDER_LINES_KEPT) begin
        env.check_fail("the offender's layer fits its ways, so it does not thrash");
      end else if (bytes < floor_bytes) begin
        env.check_fail($sformatf("the thrashing offender read %0d bytes, fewer than the %0d its frames need",
                                 bytes, floor_bytes));
      end
    end

    // compare the last complete frame of each eye with the model
    for (int e = 0; e < 2; e++) begin
      cfg = env.active_cfg[e];
      if (offender == OFFENDER_DECERR) begin
        cfg.ctx_halted[3] = 1'b1;
      end
      env.render(e, cfg, exp_pix, exp_prot);
      if (frames_of(e) - 1 <= first_frame[e]) begin
        env.check_fail($sformatf("eye %0d completed no frame after the cold one", e));
      end
      void'(compare_frame(e, frames_of(e) - 1, exp_pix, exp_prot, TOL));
    end
  endtask

  // Compare the write-burst shares with the weights in force.
  function automatic void be_shares_at(input string what, input longint unsigned bursts[BE_COUNT],
                                       input int weights[BE_COUNT]);
    longint unsigned sum = 0;
    int weight_sum = 0;
    for (int i = 0; i < BE_COUNT; i++) begin
      sum += bursts[i];
      weight_sum += weights[i];
    end
    env.checks_done++;
    if (sum == 0) begin
      env.check_fail($sformatf("%s: no writeback burst in the window", what));
      return;
    end
    for (int i = 0; i < BE_COUNT; i++) begin
      real share = real'(bursts[i]) / real'(sum);
      real expected = real'(weights[i]) / real'(weight_sum);
      real error = (share - expected) / expected;
      $display("%s: ctx %0d weight %0d share %0.4f, expected %0.4f, off by %0.2f%% (bound 5%%)",
               what, BE_FIRST + i, weights[i], share, expected, 100.0 * error);
      if (error > SHARE_TOLERANCE || error < -SHARE_TOLERANCE) begin
        env.target_miss("be_share", $sformatf("%s: ctx %0d share %0.4f is more than 5%% from %0.4f",
                                              what, BE_FIRST + i, share, expected));
      end
    end
  endfunction

  function automatic void be_shares(input string what, input longint unsigned bursts[BE_COUNT]);
    int weights[BE_COUNT];
    for (int i = 0; i < BE_COUNT; i++) begin
      weights[i] = be_weight(i);
    end
    be_shares_at(what, bursts, weights);
  endfunction

  task automatic test_be_shares();
    longint unsigned bursts[BE_COUNT];
    int underruns;
    watchdog_cycles = 600_000;
    env.fill_texture(RGBA8, BASE_TEX, 640, 160, 160, 0);
    be_phase(OFFENDER_NONE, bursts, underruns);
    be_shares("best-effort shares over 200000 cycles", bursts);
    env.checks_done++;
    $display("underrun beats in the window: %0d (bound 0)", underruns);
    if (underruns != 0) begin
      env.check_fail($sformatf("%0d underrun beats in the window", underruns));
    end
  endtask

  // The same shares with every write response 400 cycles late, so the write
  // cap of each context must cover the round trip.
  task automatic test_be_shares_slow_writes();
    mem.set_write_response(400, 400, 0);
    $display("write responses 400 cycles late");
    test_be_shares();
  endtask

  // write responses owed to each stream ID, and the most seen

  always @(posedge clk) begin
    if (!(rst_n && mem_rst_n)) begin
      for (int i = 0; i < 16; i++) begin
        wr_sid_of_id[i].delete();
      end
      for (int u = 0; u < 256; u++) begin
        wr_owed_sid[u] = 0;
      end
    end else begin
      if (awvalid && awready) begin
        wr_sid_of_id[awid].push_back(int'(awuser));
        wr_owed_sid[awuser]++;
        if (wr_owed_sid[awuser] > wr_owed_max[awuser]) begin
          wr_owed_max[awuser] = wr_owed_sid[awuser];
        end
      end
      if (bvalid && bready && wr_sid_of_id[bid].size() != 0) begin
        wr_owed_sid[wr_sid_of_id[bid].pop_front()]--;
      end
    end
  end

  // Every write response comes 1600 cycles after its burst. The weight-4
  // context writes about 3.2 bytes per cycle here at 400 cycles, under the
  // 10 its write cap of 4096 bytes carries at that latency, so the cap would
  // never be reached. At 1600 cycles the cap carries 2.56 bytes per cycle
  // and holds it, and the shares must still follow the weights.
  // Reads are made cheap (four ways, caps of 32, 60 to 120 cycles) so that
  // the writes, not the texel reads, bound the writeback rate.
  localparam int WB_LATENCY = 1600;
  localparam int WB_WRITE_CAP = 64;

  task automatic test_weak_wb_latency();
    longint unsigned bursts[BE_COUNT];
    int underruns;
    watchdog_cycles = 600_000;
    env.fill_texture(RGBA8, BASE_TEX, 640, 160, 160, 0);
    mem.set_write_response(WB_LATENCY, WB_LATENCY, 0);
    mem.set_latency(60, 120);
    be_ways = 8'b1111_0000;
    be_caps = 32;
    be_read_caps = 32;
    for (int u = 0; u < 256; u++) begin
      wr_owed_max[u] = 0;
    end
    be_phase(OFFENDER_NONE, bursts, underruns);
    be_shares($sformatf("best-effort shares at %0d cycles of write latency", WB_LATENCY), bursts);
    note($sformatf("underrun beats in the window: %0d, measured by top_be_shares", underruns));

    // the weight-4 context must reach the write cap, or the cap was not in play
    env.checks_done++;
    $display("write responses owed at most: ctx 4 %0d, ctx 5 %0d, ctx 6 %0d (write cap %0d)",
             wr_owed_max[be_sid(0)], wr_owed_max[be_sid(1)], wr_owed_max[be_sid(2)],
             WB_WRITE_CAP);
    if (wr_owed_max[be_sid(2)] < WB_WRITE_CAP) begin
      env.check_fail($sformatf("ctx 6 owed at most %0d write responses, so the write rate never met the write cap",
                               wr_owed_max[be_sid(2)]));
    end
  endtask

  // Run without and then with the offender from the same reset state and
  // memory seed, and compare the writeback throughput of the others.
  // The writeback jobs are of eye 0 only. A job of eye 1 would composite the
  // offender's layer with reads of its own context, so the job's context
  // would take the DECERR itself, or thrash in its own ways, and be an
  // offender too.
  task automatic test_be_offender(input int offender);
    longint unsigned without[BE_COUNT];
    longint unsigned with_offender[BE_COUNT];
    int underruns_without;
    int underruns_with;
    int jobs_without[BE_COUNT];
    int jobs_with[BE_COUNT];
    string name = (offender == OFFENDER_DECERR) ? "DECERR" : "thrash";
    watchdog_cycles = 1_200_000;

    env.fill_texture(RGBA8, BASE_TEX, 640, 160, 160, 0);
    if (offender == OFFENDER_DECERR) begin
      slr_tb_mem_pkg::add_err_range(ERR_TEX, ERR_TEX + 256 * 65 - 1, AXI_RESP_DECERR);
    end else begin
      env.fill_texture(RGBA8, THRASH_TEX, 2048, 512, 512, 0);
    end
    be_phase(OFFENDER_NONE, without, underruns_without, 2'b01);
    jobs_without = be_jobs_done;
    target_reset();
    be_phase(offender, with_offender, underruns_with, 2'b01);
    jobs_with = be_jobs_done;

    be_shares($sformatf("%s run without the offender", name), without);
    be_shares($sformatf("%s run with the offender", name), with_offender);
    for (int i = 0; i < BE_COUNT; i++) begin
      real move = (without[i] == 0) ? 1.0 :
                  (real'(with_offender[i]) - real'(without[i])) / real'(without[i]);
      env.checks_done++;
      $display("%s: ctx %0d write bursts %0d without and %0d with the offender, moved %0.2f%% (bound 5%%)",
               name, BE_FIRST + i, without[i], with_offender[i], 100.0 * move);
      if (move > MOVE_TOLERANCE || move < -MOVE_TOLERANCE) begin
        env.target_miss("be_share", $sformatf("%s: ctx %0d throughput moved by %0.2f%%", name,
                                              BE_FIRST + i, 100.0 * move));
      end
    end

    // A count of whole jobs taken at both ends of the window can differ by
    // one between runs of equal throughput, so one job is allowed.
    for (int i = 0; i < BE_COUNT; i++) begin
      env.checks_done++;
      $display("%s: ctx %0d completed %0d jobs without and %0d with the offender (bound 1 job)",
               name, BE_FIRST + i, jobs_without[i], jobs_with[i]);
      if (jobs_with[i] < jobs_without[i] - 1 || jobs_with[i] > jobs_without[i] + 1) begin
        env.check_fail($sformatf("%s: ctx %0d completed %0d jobs with the offender and %0d without",
                                 name, BE_FIRST + i, jobs_with[i], jobs_without[i]));
      end
    end
    env.checks_done++;
    $display("%s: underrun beats in the window %0d without and %0d with the offender (bound 0)",
             name, underruns_without, underruns_with);
    if (underruns_with != 0 || underruns_without != 0) begin
      env.check_fail($sformatf("%s: underruns in the window, %0d without and %0d with the offender",
                               name, underruns_without, underruns_with));
    end
  endtask

  // ---------------------------------------------------------------------------
  // lead-floor fill of a rate-limited context

  localparam int LEAD_FLOOR_RATE = 2000;
  localparam int LEAD_FLOOR_LOW_RATE = 200;

  // ctx 3 flagged limited, eye 0 below the lead floor, and each context
  // limited in the cache while eye 0 is below the floor
  bit              lead_floor_on = 1'b0;
  longint unsigned lead_floor_limited = 0;
  longint unsigned lead_floor_low = 0;
  longint unsigned lead_floor_held[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n && lead_floor_on) begin
      if (u_dut.ctx_limited[3]) begin
        lead_floor_limited++;
      end
      if (u_dut.lead_low[0]) begin
        lead_floor_low++;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (probe_limited[c]) lead_floor_held[c]++;
        end
      end
    end
  end

  // With expect_fill set, ctx 3's rate is low enough that its bucket runs
  // dry, so its fill colour must appear after the cold frame. With
  // base_reset_caps set, ctx 0 keeps its reset C_RATE and C_CAP, so it is
  // never over its own limits and its fill colour must never appear.
  task automatic test_lead_floor(input int rate = LEAD_FLOOR_RATE, input bit expect_fill = 1'b0,
                                 input bit base_reset_caps = 1'b0);
    hmat_t h;
    ref_eye_t cfg;
    ref_eye_t fill_cfg;
    longint unsigned start;
    longint unsigned limited_bytes;
    int fills_after_first;
    int first_underruns;
    int fill_pixels = 0;
    int base_released = 0;
    int frames_start;
    int last_frame;
    bit late = 1'b0;
    longint unsigned frame_end;
    real microseconds;
    localparam int WIDTH = 2160;
    localparam int HEIGHT = 64;
    localparam int FRAMES = 3;
    localparam int FRAME_PERIOD = (HEIGHT + 2) * LINE_CYCLES_120HZ;

    // Give each frame two panel periods from the end of the one before, so a
    // scan may start up to a whole period late before its frame is late. The
    // bound ends the test well inside its watchdog.
    localparam int FRAME_BOUND = 2 * FRAME_PERIOD;
    localparam int DEPTH = 4096;
    localparam bit [7:0] SID_BASE = 8'h20;
    localparam bit [7:0] SID_LIMITED = 8'h23;
    localparam int unsigned FILL3 = 32'h8040_2010;
    watchdog_cycles = 1_000_000;

    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(200, 100, 50));
    env.fill_texture(RGBA8, BASE_TEX, EYE_TEX_PITCH, EYE_TEX_SIZE, 128, 0);
    env.fill_texture(RGB10A2, EYE_TEX0, EYE_TEX_PITCH, EYE_TEX_SIZE, 80, 1);
    note("textures filled");

    // base layer of ctx 0 under the full-panel layer of the limited ctx 3
    if (base_reset_caps) begin
      ctx_open(0, .weight(1), .ways(8'b0000_0011), .sid(SID_BASE), .prot(NONSECURE),
               .write_limits(1'b0));
    end else begin
      ctx_open(0, .weight(1), .ways(8'b0000_0011), .sid(SID_BASE), .prot(NONSECURE),
               .out_cap(64), .mshr_cap(64));
    end
    ctx_open(3, .weight(4), .ways(8'b0000_1100), .rd_bytes_per_us(rate), .sid(SID_LIMITED),
             .prot(NONSECURE), .depth(DEPTH), .fill(FILL3));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(BASE_TEX), .pitch(EYE_TEX_PITCH),
               .w(EYE_TEX_SIZE), .h(128), .border(32'hFF00_4080));
    layer_bind(3, .eye(LEFT), .layer(1), .fmt(RGB10A2), .base(40'h80_0000_0000), .pitch(8704),
               .w(2176), .h(2176), .border(32'h0000_0000));
    make_homography(h, 2.0, 1.0, WIDTH / 2.0, HEIGHT / 2.0, EYE_TEX_SIZE / 2.0, 64.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, 0.0, 1.0, WIDTH / 2.0, HEIGHT / 2.0, EYE_TEX_SIZE / 2.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(1));
    sink_timing_lines(WIDTH);

    // run the frames, counting the limited context's reads
    foreach (ar_bytes_of_sid[s]) begin
      ar_bytes_of_sid[s] = 0;
    end
    sid_count_on = 1'b1;
    start = cycle;
    run_frames(1);
    first_underruns = sink0.underrun_beats;
    stall_clear();
    stall_on = 1'b1;
    lead_floor_limited = 0;
    lead_floor_low = 0;
    foreach (lead_floor_held[c]) lead_floor_held[c] = 0;
    lead_floor_on = 1'b1;

    // run the frames after the cold one, each within its bound
    frames_start = frames_of(0);
    frame_end = cycle;
    while (!late && frames_of(0) < frames_start + FRAMES - 1) begin
      int done_before = frames_of(0);
      while (frames_of(0) == done_before && cycle - frame_end < FRAME_BOUND) begin
        @(posedge clk);
      end
      if (frames_of(0) == done_before) begin
        late = 1'b1;
        env.target_miss("frame_time", $sformatf("output 0 frame %0d did not end within %0d cycles of frame %0d (two periods of %0d lines of %0d cycles)",
                                                done_before, FRAME_BOUND, done_before - 1,
                                                HEIGHT + 2, LINE_CYCLES_120HZ));
      end else begin
        note($sformatf("output 0 frame %0d ended %0d cycles after frame %0d (bound %0d)",
                       done_before, cycle - frame_end, done_before - 1, FRAME_BOUND));
        frame_end = cycle;
      end
    end
    lead_floor_on = 1'b0;
    stall_on = 1'b0;
    sid_count_on = 1'b0;
    note($sformatf("after the cold frame: ctx 3 limited in %0d cycles, eye 0 below the lead floor in %0d",
                   lead_floor_limited, lead_floor_low));
    fills_after_first = sink0.underrun_beats - first_underruns;
    stall_report(0, 3);

    // the limited context stays within its bucket
    limited_bytes = ar_bytes_of_sid[SID_LIMITED];
    microseconds = real'(cycle - start) / 450.0;
    env.checks_done++;
    $display("ctx 3 read %0d bytes in %0.1f us, %0.1f bytes/us (bound %0d plus a depth of %0d)",
             limited_bytes, microseconds, real'(limited_bytes) / microseconds, rate, DEPTH);
    if (real'(limited_bytes) > rate * microseconds + DEPTH) begin
      env.check_fail($sformatf("ctx 3 read %0d bytes, more than its bucket allows", limited_bytes));
    end

    // Each pixel shows the texels or the fill colours of ctx 3 and ctx 0. The
    // rule releases every context over its own limits, and ctx 0 is held by
    // its OUT_CAP of 64 at times, so its fill colour is counted apart and
    // failed below only when ctx 0 has no limits.
    cfg = env.active_cfg[0];
    fill_cfg = cfg;
    fill_cfg.ctx_halted[3] = 1'b1;
    last_frame = late ? frames_of(0) : frames_of(0) - 1;
    for (int f = first_frame[0]; f <= last_frame; f++) begin
      row_check_t result = '{default: 0};
      int rows = (f < frames_of(0)) ? HEIGHT : held_lines(0, f);

      // A frame the sink has not started still holds the pixels of the frame
      // four before it in its slot, so a full slot there is not counted.
      if (f == frames_of(0) && rows == HEIGHT) begin
        rows = 0;
      end
      note($sformatf("frame %0d: %0d of %0d lines held", f, rows, HEIGHT));
      if (rows == 0) begin
        continue;
      end
      compare_rows(0, f, cfg, fill_cfg, 1'b1, 0, rows, result);
      report_rows($sformatf("frame %0d, pixels of the texels or of the fill colours", f), result,
                  f == first_frame[0], "underrun", "", 1'b1);
      if (f != first_frame[0]) begin
        fill_pixels += result.alternate;
        base_released += result.released;
      end
    end

    // a fill colour only from a context limited while eye 0 was below the floor
    env.checks_done++;
    $display("after the cold frame: ctx 3 fill colour in %0d pixels, ctx 0 fill colour in %0d, limited with eye 0 below the lead floor in %0d and %0d cycles",
             fill_pixels, base_released, lead_floor_held[3], lead_floor_held[0]);
    if (fill_pixels != 0 && lead_floor_held[3] == 0) begin
      env.check_fail("ctx 3 shows its fill colour but was never limited while eye 0 was below the lead floor");
    end
    if (base_released != 0 && lead_floor_held[0] == 0) begin
      env.check_fail("ctx 0 shows its fill colour but was never limited while eye 0 was below the lead floor");
    end

    // no fill colour of a base context at the reset caps
    if (base_reset_caps) begin
      env.checks_done++;
      $display("ctx 0 at the reset caps: fill colour in %0d pixels after the cold frame (bound 0), %0d display slots released in the run",
               base_released, env.released_display[0]);
      if (base_released != 0) begin
        env.target_miss("release", $sformatf("ctx 0 has no limits of its own but shows its fill colour in %0d pixels after the cold frame",
                                             base_released));
      end
    end

    // a context held by its bucket must show its fill colour
    if (expect_fill) begin
      env.checks_done++;
      $display("ctx 3 fill colour in %0d pixels after the cold frame, limited in %0d cycles",
               fill_pixels, lead_floor_limited);
      if (lead_floor_limited == 0) begin
        env.check_fail($sformatf("ctx 3 at %0d bytes/us was never limited, so the case is void",
                                 rate));
      end
      if (fill_pixels == 0) begin
        env.target_miss("no_release", "no pixel after the cold frame shows ctx 3's fill colour");
      end
    end

    // no underrun after the cold frame
    env.checks_done++;
    $display("underrun beats: %0d in the cold frame, %0d after it (bound 0)", first_underruns,
             fills_after_first);
    if (fills_after_first != 0) begin
      env.target_miss("underrun", $sformatf("%0d underrun beats after the cold frame",
                                            fills_after_first));
    end
  endtask

  // ---------------------------------------------------------------------------
  // fill colour of a display context at its MSHR cap, last line of a frame

  // cycles of eye 0 below the lead floor
  bit              end_fill_on = 1'b0;
  longint unsigned end_fill_low = 0;

  always @(posedge clk) begin
    if (rst_n && end_fill_on && u_dut.lead_low[0]) begin
      end_fill_low++;
    end
  end

  // The display context of eye 0 holds at most four misses and minifies by
  // two, so the eye falls below the lead floor and its waits are released.
  // Skipped row pairs leave the last line of a frame as the one that still
  // reaches the output in time, and it shows the context's fill colour.
  task automatic test_frame_end_fill();
    hmat_t h;
    ref_eye_t cfg;
    int last_line_fill = 0;
    int released = 0;
    int mshr_cap = 4;
    real step = 2.0;
    localparam int WIDTH = 256;
    localparam int HEIGHT = 32;
    localparam int FRAMES = 3;
    localparam int unsigned FILL0 = 32'hFF20_4080;
    watchdog_cycles = 1_000_000;
    void'($value$plusargs("END_FILL_MSHR_CAP=%d", mshr_cap));
    void'($value$plusargs("END_FILL_STEP=%f", step));

    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(200, 100, 50));
    env.fill_texture(RGBA8, BASE_TEX, EYE_TEX_PITCH, EYE_TEX_SIZE, 128, 0);
    note("texture filled");

    // one layer of a display context with a small MSHR cap
    ctx_open(0, .weight(1), .ways(8'b0000_1111), .sid(8'h20), .prot(NONSECURE), .out_cap(8),
             .mshr_cap(mshr_cap), .fill(FILL0));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(BASE_TEX), .pitch(EYE_TEX_PITCH),
               .w(EYE_TEX_SIZE), .h(128), .border(32'hFF00_4080));
    make_homography(h, 2.0, step, WIDTH / 2.0, HEIGHT / 2.0, EYE_TEX_SIZE / 2.0, 64.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    sink_timing_lines(WIDTH);

    // run the frames
    end_fill_low = 0;
    end_fill_on = 1'b1;
    run_frames(FRAMES);
    end_fill_on = 1'b0;
    note($sformatf("eye 0 below the lead floor in %0d cycles", end_fill_low));

    // each pixel shows the model, the underrun colour or the context's fill colour
    cfg = env.active_cfg[0];
    for (int f = first_frame[0]; f < frames_of(0); f++) begin
      row_check_t result = '{default: 0};
      compare_rows(0, f, cfg, cfg, 1'b0, 0, HEIGHT, result);
      report_rows($sformatf("frame %0d against the model, the underrun colour and the fill colour",
                            f), result, 1'b1);
      released += result.released;
      last_line_fill += result.released_last_line;
    end

    // the case must have occurred
    env.checks_done++;
    $display("fill colour of ctx 0 in %0d pixels, %0d of them on line %0d",
             released, last_line_fill, HEIGHT - 1);
    if (end_fill_low == 0) begin
      env.check_fail("eye 0 never fell below the lead floor, so the case is void");
    end
    if (last_line_fill == 0) begin
      env.check_fail($sformatf("no pixel of line %0d shows the fill colour of ctx 0", HEIGHT - 1));
    end
  endtask

  // ---------------------------------------------------------------------------
  // reference barrel mesh

  localparam longint unsigned PERF_MESH0 = 40'h8C_0000_0000;
  localparam longint unsigned PERF_MESH1 = 40'h8C_0100_0000;

  function automatic longint unsigned perf_mesh(input int eye);
    return eye == 0 ? PERF_MESH0 : PERF_MESH1;
  endfunction

  function automatic int mesh_coordinate(input real value);
    real scaled = value * 65536.0;
    if (scaled >= 2147483647.0) return 32'h7FFF_FFFF;
    if (scaled <= -2147483648.0) return 32'h8000_0000;
    return round_fixed(value, 16);
  endfunction

  // Write the panel mesh of the mesh tests: radial term 0.12 (r = 1 at the
  // half width) and channel scales 1.02, 1.0 and 0.98.
  function automatic void reference_barrel(input longint unsigned base, input int width,
                                           input int height);
    real scale[3] = '{1.02, 1.0, 0.98};
    real cx = width / 2.0;
    real cy = height / 2.0;
    for (int j = 0; j <= height / 16; j++) begin
      for (int i = 0; i <= width / 16; i++) begin
        real ox = 16.0 * i - cx;
        real oy = 16.0 * j - cy;
        real radial = 1.0 + 0.12 * (ox * ox + oy * oy) / (cx * cx);
        longint unsigned addr = (base + (longint'(j) * (width / 16 + 1) + i) * 32) &
                                64'hFF_FFFF_FFFF;
        for (int c = 0; c < 3; c++) begin
          slr_tb_mem_pkg::write32(addr + 8 * c, mesh_coordinate(cx + ox * radial * scale[c]));
          slr_tb_mem_pkg::write32(addr + 8 * c + 4, mesh_coordinate(cy + oy * radial * scale[c]));
        end
        slr_tb_mem_pkg::write32(addr + 24, 32'hDEAD_BEEF);
        slr_tb_mem_pkg::write32(addr + 28, 32'h0BAD_F00D);
      end
    end
    note($sformatf("reference barrel mesh at 0x%010h: %0dx%0d vertices", base, width / 16 + 1,
                   height / 16 + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // texel cache slot rate

  localparam real CACHE_RATE_BOUND = 0.95;

  bit              cache_rate_on = 1'b0;
  longint unsigned cache_cycles = 0;
  longint unsigned cache_offered[2] = '{0, 0};
  longint unsigned cache_taken[2] = '{0, 0};
  longint unsigned cache_in[2] = '{0, 0};
  longint unsigned cache_out = 0;

  // Attribute each cycle with a slot offered and the output ready to the
  // eye of that slot, so both modes can share one run.
  always @(posedge clk) begin
    if (rst_n && cache_rate_on) begin
      int eye;
      eye = int'(u_dut.pdiv_out.slot.eye);
      cache_cycles++;
      if (u_dut.pdiv_valid && u_dut.tex_ready) begin
        cache_offered[eye]++;
        if (u_dut.pdiv_ready) begin
          cache_taken[eye]++;
        end
      end
      if (u_dut.pdiv_valid && u_dut.pdiv_ready) begin
        cache_in[eye]++;
      end
      if (u_dut.tex_valid && u_dut.tex_ready) begin
        cache_out++;
      end
    end
  end

  // The left eye samples in mesh mode with the reference barrel mesh and the
  // right eye in homography mode, over a small minified texture area that
  // stays in the cache. Both outputs drain one beat per clock with no
  // horizontal blank. +MESH_HEIGHT changes the panel height.
  task automatic test_mesh_cache_rate();
    hmat_t h;
    localparam int WIDTH = 256;
    localparam int TEX_W = 288;
    localparam int TEX_H = 96;
    localparam int PITCH = 4 * TEX_W;
    localparam int WARM_FRAMES = 2;
    int height = 128;
    real rate[2];
    watchdog_cycles = 400_000;

    void'($value$plusargs("MESH_HEIGHT=%d", height));
    panel_setup(WIDTH, height);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, PITCH, TEX_W, TEX_H, 0);
    env.fill_texture(RGBA8, TEX1, PITCH, TEX_W, TEX_H, 2);
    reference_barrel(PERF_MESH0, WIDTH, height);
    ctx_open(0, .ways(8'b0000_1111), .sid(8'h70), .prot(NONSECURE), .out_cap(64), .mshr_cap(64));
    ctx_open(1, .ways(8'b1111_0000), .sid(8'h71), .prot(NONSECURE), .out_cap(64), .mshr_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(PITCH), .w(TEX_W),
               .h(TEX_H), .mesh(PERF_MESH0), .warp(MESH));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(PITCH), .w(TEX_W),
               .h(TEX_H), .warp(HOMOGRAPHY));
    make_homography(h, 5.0, 0.25, WIDTH / 2.0, height / 2.0, TEX_W / 2.0, TEX_H / 2.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -5.0, 0.25, WIDTH / 2.0, height / 2.0, TEX_W / 2.0, TEX_H / 2.0);
    pose_write(.eye(RIGHT), .h(h));
    sink_timing(256, 0, 12 * (WIDTH / 2));

    // warm the cache over the first frame, then count
    run_frames(1);
    cache_rate_on = 1'b1;
    run_frames(WARM_FRAMES);
    cache_rate_on = 1'b0;

    for (int e = 0; e < 2; e++) begin
      string mode = (e == 0) ? "mesh" : "homography";
      rate[e] = (cache_offered[e] == 0) ? 0.0 : real'(cache_taken[e]) / real'(cache_offered[e]);
      env.checks_done++;
      $display("%s mode (eye %0d): texel cache input took %0.4f slots per clock with a slot offered and its output ready, %0d of %0d cycles (bound %0.2f)",
               mode, e, rate[e], cache_taken[e], cache_offered[e], CACHE_RATE_BOUND);
      note($sformatf("%s mode: %0d slots entered the cache over %0d warm cycles", mode, cache_in[e],
                     cache_cycles));
      if (cache_offered[e] == 0) begin
        env.check_fail($sformatf("no %s slot was offered to the texel cache", mode));
      end else if (rate[e] < CACHE_RATE_BOUND) begin
        env.check_fail($sformatf("%s mode: texel cache took %0.4f slots per clock, below %0.2f",
                                 mode, rate[e], CACHE_RATE_BOUND));
      end
    end
    $display("texel cache: %0d slots left over %0d warm cycles, %0.4f per clock for both eyes",
             cache_out, cache_cycles, real'(cache_out) / real'(cache_cycles));

    for (int f = 1; f <= WARM_FRAMES; f++) begin
      check_frame(.eye(LEFT), .tol_lsb(TOL), .frame(f));
      check_frame(.eye(RIGHT), .tol_lsb(TOL), .frame(f));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dispatch

  task automatic run_target_test(input string name, output bit found);
    int width = 2160;
    int height = 2160;
    int slices = 64;
    int jobs = 12;
    found = 1'b1;
    case (name)
      "top_target1", "top_target1_short", "top_target1_short_light", "top_target1_mesh",
          "top_target1_mesh_short": begin
        if (name != "top_target1" && name != "top_target1_mesh") begin
          height = 128;
          slices = 8;
        end
        t1_load(name == "top_target1_short_light");
        void'($value$plusargs("T1_WIDTH=%d", width));
        void'($value$plusargs("T1_HEIGHT=%d", height));
        void'($value$plusargs("T1_SLICES=%d", slices));
        void'($value$plusargs("T1_JOBS=%d", jobs));
        test_target1(width, height, slices, jobs,
                     name == "top_target1_mesh" || name == "top_target1_mesh_short");
      end
      "top_t1_shortfall": begin
        real shortfall = 0.10;
        t1_load(1'b0);
        void'($value$plusargs("T1_SHORTFALL=%f", shortfall));
        test_target1(width, 128, 8, jobs, 1'b0, shortfall);
      end
      "top_mesh_cache_rate": test_mesh_cache_rate();
      "top_latency_pose": test_latency_pose();
      "top_latency_pose_mesh": test_latency_pose(1'b1);
      "top_be_shares": test_be_shares();
      "top_be_shares_slow_writes": test_be_shares_slow_writes();
      "top_be_decerr": test_be_offender(OFFENDER_DECERR);
      "top_be_thrash": test_be_offender(OFFENDER_THRASH);
      "top_lead_floor": test_lead_floor();
      "top_frame_end_fill": test_frame_end_fill();
      "top_lead_floor_limited": test_lead_floor(LEAD_FLOOR_LOW_RATE, 1'b1);
      "top_lead_floor_reset_base": test_lead_floor(LEAD_FLOOR_LOW_RATE, 1'b1, 1'b1);
      "top_weak_wb_latency": test_weak_wb_latency();
      default: found = 1'b0;
    endcase
  endtask
