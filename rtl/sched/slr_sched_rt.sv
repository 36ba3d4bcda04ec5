// Real-time issue, lead and pacing

module slr_sched_rt
  import slr_pkg::*;
  import slr_sched_pkg::*;
#(
    parameter int FRAME_START_QUADS = 0,
    parameter int SLICE_START_QUADS = 96,
    parameter int RT_BACKLOG_QUADS  = 1536,
    parameter int SKIP_LATENCY      = 128
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // shared configuration and slot structs, of which only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                                  i_glb,
    input  slot_t                                     i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      i_retire_valid,
    input  logic     [  NUM_EYES-1:0]                 i_pose_bank,
    input  logic     [  NUM_EYES-1:0]                 i_pose_pending,
    input  logic     [  NUM_EYES-1:0]                 i_pose_busy,
    output logic     [  NUM_EYES-1:0]                 o_pose_flip,
    input  logic     [  NUM_EYES-1:0]                 i_bind_bank,
    input  logic     [  NUM_EYES-1:0]                 i_bind_pending,
    input  logic     [  NUM_EYES-1:0]                 i_bind_busy,
    output logic     [  NUM_EYES-1:0]                 o_bind_flip,
    input  logic     [  NUM_EYES-1:0][          15:0] i_lines_consumed,
    input  logic     [  NUM_EYES-1:0]                 i_quad_taken,
    output logic                                      o_pf_valid,
    input  logic                                      i_pf_ready,
    output pf_req_t                                   o_pf,
    input  logic     [  NUM_EYES-1:0]                 i_pf_done,
    input  logic                                      i_decide,
    input  logic                                      i_adv,
    input  logic                                      i_rt_unit,
    input  logic     [LIVE_CNT_W-1:0]                 i_rt_quads,
    input  logic                                      i_gen,
    input  logic                                      i_gen_eye,
    input  logic     [LIVE_CNT_W-1:0]                 i_gen_quads,
    output logic     [  NUM_EYES-1:0]                 o_rt_ok,
    output logic                                      o_rt_pick,
    output logic                                      o_rt_eye,
    output logic     [  NUM_EYES-1:0]                 o_skip,
    output logic     [  NUM_EYES-1:0][    LEAD_W-1:0] o_produced,
    output logic     [  NUM_EYES-1:0][   COORD_W-1:0] o_row_y,
    output logic     [  NUM_EYES-1:0][    SKIP_W-1:0] o_pair_skip,
    output logic     [  NUM_EYES-1:0][SET_BANK_W-1:0] o_pair_pose_bank,
    output logic     [  NUM_EYES-1:0][SET_BANK_W-1:0] o_pair_bind_bank
);

  localparam logic [LEAD_W-1:0] LEAD_ROOM = LEAD_W'(LINE_FIFO_LINES - 2);
  localparam logic [LEAD_W-1:0] ROW_PAIR_LINES = LEAD_W'(2);
  localparam logic [COORD_W-1:0] ROW_STEP = COORD_W'(2);
  localparam logic [COORD_W-1:0] SLICE_STEP = COORD_W'(SLICE_LINES);
  localparam logic [BACKLOG_W-1:0] FRAME_START_LIMIT = BACKLOG_W'(FRAME_START_QUADS);
  localparam logic [BACKLOG_W-1:0] SLICE_START_LIMIT = BACKLOG_W'(SLICE_START_QUADS);
  localparam logic [BACKLOG_W:0] BACKLOG_LIMIT = (BACKLOG_W + 1)'(RT_BACKLOG_QUADS);

  // lateness estimate widths and the cycles it takes to settle
  localparam int TIME_W = 16;
  localparam int LEAD_C_W = 5;
  localparam int SCAN_W = LEAD_C_W + TIME_W;
  localparam int COST_W = BACKLOG_W + 2;
  localparam int SLACK_W = SCAN_W + 1;
  localparam int SETTLE = 5;
  localparam int SETTLE_W = $clog2(SETTLE + 1);
  localparam logic [LEAD_C_W-1:0] LEAD_C_MAX = '1;
  localparam logic [TIME_W-1:0] TIME_MAX = '1;
  localparam logic [SKIP_W-1:0] SKIP_MAX = '1;
  localparam logic [COST_W-1:0] LATENCY = COST_W'(SKIP_LATENCY);

  // check whether a backlog leaves room for a row pair, a slice's first or a
  // frame's first
  function automatic logic pace_fits(logic [BACKLOG_W-1:0] backlog, logic [COORD_W-1:0] width,
                                     logic slice_first, logic frame_first);
    return ({1'b0, backlog} + (BACKLOG_W + 1)'(width >> 1) <= BACKLOG_LIMIT)
           && (!slice_first || (backlog <= SLICE_START_LIMIT))
           && (!frame_first || (backlog <= FRAME_START_LIMIT));
  endfunction

  logic        [NUM_EYES-1:0][  COORD_W-1:0] row_y_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] produced_r;
  logic signed [  LEAD_W-1:0]                lead            [NUM_EYES];
  logic        [NUM_EYES-1:0]                pair_step;
  logic        [NUM_EYES-1:0]                frame_step;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] produced_nxt;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] frame_base_nxt;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] consumed_next_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] lead_same_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] lead_step_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] started_same_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] started_step_r;
  logic        [NUM_EYES-1:0]                count_same;
  logic        [NUM_EYES-1:0]                count_step;
  logic        [NUM_EYES-1:0]                count_known;
  logic        [  LEAD_W-1:0]                lead_limit;
  logic        [NUM_EYES-1:0][          1:0] due_at;
  logic        [NUM_EYES-1:0][          1:0] caught_at;
  logic        [NUM_EYES-1:0][          1:0] started_at;
  logic        [         1:0][          1:0] order_at;
  logic        [NUM_EYES-1:0]                caught_up;
  logic                                      eye1_first;
  logic        [NUM_EYES-1:0]                rt_pose_bank_r;
  logic        [NUM_EYES-1:0]                frame_bind_r;
  logic        [NUM_EYES-1:0]                next_bind_r;
  pf_state_e   [NUM_EYES-1:0]                pf_state_r;
  logic        [NUM_EYES-1:0][          7:0] pf_slice_r;
  logic        [NUM_EYES-1:0]                pf_frame_r;
  logic                                      tie_eye_r;
  logic        [NUM_EYES-1:0][BACKLOG_W-1:0] backlog_r;
  logic        [NUM_EYES-1:0][BACKLOG_W-1:0] backlog_now;
  logic        [NUM_EYES-1:0]                due;
  logic        [NUM_EYES-1:0]                frame_start;
  logic        [NUM_EYES-1:0]                slice_start;
  logic        [NUM_EYES-1:0]                pace_gen;
  logic        [NUM_EYES-1:0]                pace_idle;
  logic        [NUM_EYES-1:0]                pace_ok;
  logic        [NUM_EYES-1:0]                pf_can;
  logic                                      pf_launch;
  logic                                      pf_eye;
  logic                                      pf_bank;
  logic                                      pf_valid_r;
  pf_req_t                                   pf_r;
  logic        [NUM_EYES-1:0]                grant;

  // lateness estimate and skips
  logic        [NUM_EYES-1:0][BACKLOG_W-1:0] untaken_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] consumed_seen_r;
  logic        [NUM_EYES-1:0]                line_seen_r;
  logic        [NUM_EYES-1:0][   TIME_W-1:0] since_line_r;
  logic        [NUM_EYES-1:0][   TIME_W-1:0] line_time_r;
  logic        [NUM_EYES-1:0][   LEAD_W-1:0] frame_base_r;
  logic        [NUM_EYES-1:0]                frame_started;
  logic        [NUM_EYES-1:0]                s0_ahead_r;
  logic        [NUM_EYES-1:0][ LEAD_C_W-1:0] s0_lead_r;
  logic        [NUM_EYES-1:0][BACKLOG_W-1:0] s0_untaken_r;
  logic        [NUM_EYES-1:0][   TIME_W-1:0] s0_since_r;
  logic        [NUM_EYES-1:0][   TIME_W-1:0] s0_time_r;
  logic        [NUM_EYES-1:0]                s1_ahead_r;
  logic        [NUM_EYES-1:0][   COST_W-1:0] s1_cost_r;
  logic        [NUM_EYES-1:0][   SCAN_W-1:0] s1_lead_time_r;
  logic        [NUM_EYES-1:0][   TIME_W-1:0] s1_since_r;
  logic        [NUM_EYES-1:0]                s2_ahead_r;
  logic        [NUM_EYES-1:0][   COST_W-1:0] s2_cost_r;
  logic        [NUM_EYES-1:0][   SCAN_W-1:0] s2_scan_r;
  logic        [NUM_EYES-1:0]                s3_ahead_r;
  logic        [NUM_EYES-1:0][  SLACK_W-1:0] s3_slack_r;
  logic        [NUM_EYES-1:0]                late_r;
  logic        [NUM_EYES-1:0][ SETTLE_W-1:0] settle_r;
  logic        [NUM_EYES-1:0]                settle_hold_r;
  logic        [NUM_EYES-1:0][   SKIP_W-1:0] skip_count_r;
  logic        [NUM_EYES-1:0]                skippable;
  logic        [NUM_EYES-1:0]                skip;

  // lead of each eye against the lines the sink has taken
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      lead[e] = $signed(produced_r[e] - i_lines_consumed[e]);
    end
  end

  // Keep each eye's lead and frame offset in flops, both for the sink's
  // count of this cycle and for one line more, so that the checks of the
  // next cycle need only compare the port with its copy. The lead checks
  // reach the pose flip, and a compare or subtraction on the port left too
  // little of the cycle for it. The output's count never steps by more than
  // one line a cycle. A count that moves otherwise holds the eye's skip and
  // the display grants of both eyes for that cycle, because the order of
  // the leads is not known then.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pair_step[e] = grant[e] || skip[e];
      frame_step[e] = grant[e] && (row_y_r[e] + ROW_STEP >= i_glb.height);
      produced_nxt[e] = pair_step[e] ? produced_r[e] + ROW_PAIR_LINES : produced_r[e];
      frame_base_nxt[e] = frame_step[e] ? produced_r[e] + ROW_PAIR_LINES : frame_base_r[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        consumed_next_r[e] <= LEAD_W'(1);
        lead_same_r[e] <= '0;
        lead_step_r[e] <= '1;
        started_same_r[e] <= '0;
        started_step_r[e] <= LEAD_W'(1);
      end
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        logic [LEAD_W-1:0] lead_base;
        logic [LEAD_W-1:0] started_base;
        logic [LEAD_W-1:0] started_new;

        // form both outcomes of this cycle's grant and skip, then choose
        lead_base = produced_r[e] - i_lines_consumed[e];
        started_base = i_lines_consumed[e] - frame_base_r[e];
        started_new = i_lines_consumed[e] - produced_r[e] - ROW_PAIR_LINES;
        consumed_next_r[e] <= i_lines_consumed[e] + 1'b1;
        if (pair_step[e]) begin
          lead_same_r[e] <= lead_base + ROW_PAIR_LINES;
          lead_step_r[e] <= lead_base + 1'b1;
        end else begin
          lead_same_r[e] <= lead_base;
          lead_step_r[e] <= lead_base - 1'b1;
        end
        if (frame_step[e]) begin
          started_same_r[e] <= started_new;
          started_step_r[e] <= started_new + 1'b1;
        end else begin
          started_same_r[e] <= started_base;
          started_step_r[e] <= started_base + 1'b1;
        end
      end
    end
  end

  // judge the leads and frame starts from flops
  always_comb begin
    if (LEAD_W'(i_glb.lead_target) <= LEAD_ROOM) begin
      lead_limit = LEAD_W'(i_glb.lead_target);
    end else begin
      lead_limit = LEAD_ROOM + 1'b1;
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      count_same[e] = (i_lines_consumed[e] == consumed_seen_r[e]);
      count_step[e] = (i_lines_consumed[e] == consumed_next_r[e]);
      count_known[e] = count_same[e] || count_step[e];
      due_at[e][0] = $signed(lead_same_r[e]) < $signed(lead_limit);
      due_at[e][1] = $signed(lead_step_r[e]) < $signed(lead_limit);
      caught_at[e][0] = $signed(lead_same_r[e]) <= 0;
      caught_at[e][1] = $signed(lead_step_r[e]) <= 0;
      started_at[e][0] = $signed(started_same_r[e]) > 0;
      started_at[e][1] = $signed(started_step_r[e]) > 0;
      caught_up[e] = count_known[e] && caught_at[e][count_step[e]];
      frame_started[e] = count_known[e] && started_at[e][count_step[e]];
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      due[e] = (count_known == '1) && due_at[e][count_step[e]];
    end
  end

  // Eye 1 goes first when its lead is below eye 0's, or equal to it on its
  // turn. Order each pair of kept leads, then choose by the port compares.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        logic signed [LEAD_W-1:0] lead_eye1;
        logic signed [LEAD_W-1:0] lead_eye0;
        lead_eye1 = $signed((a == 0) ? lead_same_r[1] : lead_step_r[1]);
        lead_eye0 = $signed((b == 0) ? lead_same_r[0] : lead_step_r[0]);
        order_at[a][b] = (lead_eye1 < lead_eye0) || (tie_eye_r && (lead_eye1 == lead_eye0));
      end
    end
    eye1_first = order_at[count_step[1]][count_step[0]];
  end

  // Count each eye's display quads from the walker to the retire of the
  // group's last slot. The group generated in this cycle is counted at once
  // because the next row pair is decided in the same cycle.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      backlog_now[e] = backlog_r[e];
      if (i_gen && (i_gen_eye == e[0])) begin
        backlog_now[e] = backlog_r[e] + BACKLOG_W'(i_gen_quads);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        logic [BACKLOG_W-1:0] count;
        count = backlog_now[e];
        if (i_retire_valid && !i_retire.be && i_retire.last && (i_retire.eye == e[0])) begin
          count = count - BACKLOG_W'(live_count(i_retire.live_quads));
        end
        backlog_r[e] <= count;
      end
    end
  end

  // Count each eye's display quads from the walker until the output takes
  // their beat from the sharpen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      untaken_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        logic [BACKLOG_W-1:0] count;
        count = untaken_r[e] - BACKLOG_W'(i_quad_taken[e]);
        if (i_gen && (i_gen_eye == e[0])) begin
          count = count + BACKLOG_W'(i_gen_quads);
        end
        untaken_r[e] <= count;
      end
    end
  end

  // time the sink's lines from the output's line ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_seen_r <= '0;
      line_seen_r <= '0;
      since_line_r <= '0;
      line_time_r <= '1;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        consumed_seen_r[e] <= i_lines_consumed[e];
        if (i_lines_consumed[e] != consumed_seen_r[e]) begin
          since_line_r[e] <= '0;
          line_seen_r[e]  <= 1'b1;
          if (line_seen_r[e]) begin
            line_time_r[e] <= (since_line_r[e] == TIME_MAX) ? TIME_MAX : since_line_r[e] + 1'b1;
          end
        end else if (since_line_r[e] != TIME_MAX) begin
          since_line_r[e] <= since_line_r[e] + 1'b1;
        end
      end
    end
  end

  // Estimate in five stages whether the next row pair can reach the line
  // FIFO in time. The untaken quads drain at two cycles each, because both
  // eyes share the filter's one quad per clock, and the row pair's first quad
  // then takes the fixed latency to the line FIFO. That must fit in the
  // cycles before the sink starts the row pair's first line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_ahead_r <= '0;
      s1_ahead_r <= '0;
      s2_ahead_r <= '0;
      s3_ahead_r <= '0;
      late_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        s0_ahead_r[e] <= (lead[e] > 0);
        s0_lead_r[e] <= (lead[e] > $signed(LEAD_W'(LEAD_C_MAX))) ? LEAD_C_MAX : LEAD_C_W'(lead[e]);
        s0_untaken_r[e] <= untaken_r[e];
        s0_since_r[e] <= (since_line_r[e] > line_time_r[e]) ? line_time_r[e] : since_line_r[e];
        s0_time_r[e] <= line_time_r[e];

        s1_ahead_r[e] <= s0_ahead_r[e];
        s1_cost_r[e] <= {1'b0, s0_untaken_r[e], 1'b0} + LATENCY;
        s1_lead_time_r[e] <= SCAN_W'(s0_lead_r[e]) * SCAN_W'(s0_time_r[e]);
        s1_since_r[e] <= s0_since_r[e];

        s2_ahead_r[e] <= s1_ahead_r[e];
        s2_cost_r[e] <= s1_cost_r[e];
        s2_scan_r[e] <= s1_lead_time_r[e] - SCAN_W'(s1_since_r[e]);

        s3_ahead_r[e] <= s2_ahead_r[e];
        s3_slack_r[e] <= SLACK_W'(s2_scan_r[e]) - SLACK_W'(s2_cost_r[e]);

        late_r[e] <= !s3_ahead_r[e] || s3_slack_r[e][SLACK_W-1];
      end
    end
  end

  // Skip a late row pair unless it is a slice's first or a frame's last, or
  // the output has not yet sent the frame's first line. Each skip waits for
  // the estimate of the row pair after it. A lead of zero or less is judged
  // at once, because the sink can pass many lines between two estimates.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      skippable[e] = i_glb.engine_en && i_glb.eye_en[e] && frame_started[e]
                     && (row_y_r[e][3:0] != 4'd0) && (row_y_r[e] + ROW_STEP < i_glb.height);
      skip[e] = skippable[e] && (settle_r[e] == '0) && (late_r[e] || caught_up[e]);
    end
  end

  assign o_skip = skip;

  // check which due eyes may start
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      frame_start[e] = (row_y_r[e] == '0);
      slice_start[e] = (row_y_r[e][3:0] == 4'd0);

      // A row pair waits until the eye's backlog leaves room for all its
      // quads, and a slice's first row pair until the backlog is short
      // enough for its first pixel to reach the line FIFO in time. A frame's
      // first row pair waits for the whole backlog to retire, because the
      // sharpen holds it behind the last row of the frame before anyway, and
      // that row may still wait for fills of a cold cache.
      // The group of a display unit counts from the cycle the issue queue
      // takes it. Judge the backlog with and without that group from flops,
      // and choose by the queue's ready last, because the ready and the
      // reset reach the pose flip through this choice.
      pace_gen[e] = pace_fits(backlog_r[e] + BACKLOG_W'(i_rt_quads), i_glb.width, slice_start[e],
                              frame_start[e]);
      pace_idle[e] = pace_fits(backlog_r[e], i_glb.width, slice_start[e], frame_start[e]);
      pace_ok[e] = (i_adv && i_rt_unit && (i_gen_eye == e[0])) ? pace_gen[e] : pace_idle[e];

      o_rt_ok[e] = i_glb.engine_en && i_glb.eye_en[e] && due[e] && pace_ok[e] && !skip[e]
                   && !(settle_hold_r[e] && (settle_r[e] != '0))
                   && (!slice_start[e]
                       || ((pf_state_r[e] == PF_READY) && (!i_pose_pending[e] || !i_pose_busy[e])));
    end
  end

  // pick the due eye with the least lead, alternating on a tie
  always_comb begin
    o_rt_pick = 1'b0;
    o_rt_eye  = 1'b0;
    if (o_rt_ok[0] && o_rt_ok[1]) begin
      o_rt_pick = 1'b1;
      o_rt_eye  = eye1_first;
    end else if (o_rt_ok[0] || o_rt_ok[1]) begin
      o_rt_pick = 1'b1;
      o_rt_eye  = o_rt_ok[1];
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      grant[e] = i_decide && o_rt_pick && (o_rt_eye == e[0]);
      o_pose_flip[e] = grant[e] && slice_start[e] && i_pose_pending[e];
    end
  end

  // banks of a row pair that starts now
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      o_row_y[e] = row_y_r[e];
      if (slice_start[e]) begin
        o_pair_pose_bank[e] = SET_BANK_W'(i_pose_bank[e] ^ i_pose_pending[e]);
      end else begin
        o_pair_pose_bank[e] = SET_BANK_W'(rt_pose_bank_r[e]);
      end
      if (row_y_r[e] == '0) begin
        o_pair_bind_bank[e] = SET_BANK_W'(next_bind_r[e]);
      end else begin
        o_pair_bind_bank[e] = SET_BANK_W'(frame_bind_r[e]);
      end
      o_produced[e]  = produced_r[e];
      o_pair_skip[e] = skip_count_r[e];
    end
  end

  // per-eye rows, banks and prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_y_r <= '0;
      produced_r <= '0;
      rt_pose_bank_r <= '0;
      frame_bind_r <= '0;
      next_bind_r <= '0;
      pf_slice_r <= '0;
      pf_frame_r <= '1;
      pf_valid_r <= 1'b0;
      pf_r <= '0;
      tie_eye_r <= 1'b0;
      frame_base_r <= '0;
      settle_r <= '0;
      settle_hold_r <= '0;
      skip_count_r <= '0;
      for (int e = 0; e < NUM_EYES; e++) begin
        pf_state_r[e] <= PF_NEED;
      end
    end else begin
      if (i_decide && o_rt_pick) begin
        tie_eye_r <= !o_rt_eye;
      end

      for (int e = 0; e < NUM_EYES; e++) begin
        if (i_pf_done[e] && (pf_state_r[e] == PF_SENT)) begin
          pf_state_r[e] <= PF_READY;
        end

        produced_r[e]   <= produced_nxt[e];
        frame_base_r[e] <= frame_base_nxt[e];
        if (grant[e]) begin
          logic [COORD_W-1:0] next_y;
          next_y = row_y_r[e] + ROW_STEP;
          row_y_r[e] <= (next_y >= i_glb.height) ? '0 : next_y;
          skip_count_r[e] <= '0;
          settle_r[e] <= SETTLE_W'(SETTLE);
          settle_hold_r[e] <= 1'b0;
          if (row_y_r[e] == '0) begin
            frame_bind_r[e] <= next_bind_r[e];
          end
          if (slice_start[e]) begin
            logic [COORD_W-1:0] next_slice_y;
            next_slice_y = row_y_r[e] + SLICE_STEP;
            rt_pose_bank_r[e] <= i_pose_bank[e] ^ i_pose_pending[e];
            pf_state_r[e] <= PF_NEED;
            pf_frame_r[e] <= (next_slice_y >= i_glb.height);
            pf_slice_r[e] <= (next_slice_y >= i_glb.height) ? 8'd0 : 8'(next_slice_y >> 4);
          end
        end else if (skip[e]) begin
          row_y_r[e] <= row_y_r[e] + ROW_STEP;
          skip_count_r[e] <= skip_count_r[e] + 1'b1;
          settle_r[e] <= SETTLE_W'(SETTLE);
          settle_hold_r[e] <= 1'b1;
        end else if (settle_r[e] != '0) begin
          settle_r[e] <= settle_r[e] - 1'b1;
        end

        if (pf_launch && (pf_eye == e[0])) begin
          pf_state_r[e] <= PF_SENT;
          if (pf_frame_r[e]) begin
            next_bind_r[e] <= pf_bank;
          end
        end
      end

      if (pf_launch) begin
        pf_valid_r <= 1'b1;
        pf_r.eye   <= pf_eye;
        pf_r.slice <= pf_slice_r[pf_eye];
        pf_r.bank  <= pf_bank;
      end else if (i_pf_ready) begin
        pf_valid_r <= 1'b0;
      end
    end
  end

  // launch one prefetch at a time; a frame's first slice commits the bindings
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      pf_can[e] = i_glb.engine_en && i_glb.eye_en[e] && (pf_state_r[e] == PF_NEED)
                  && !(pf_frame_r[e] && i_bind_pending[e] && i_bind_busy[e]);
    end
    pf_launch = i_rst_n && !pf_valid_r && (pf_can != '0);
    pf_eye = !pf_can[0];
    if (pf_frame_r[pf_eye]) begin
      pf_bank = i_bind_bank[pf_eye] ^ i_bind_pending[pf_eye];
    end else begin
      pf_bank = frame_bind_r[pf_eye];
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      o_bind_flip[e] = pf_launch && (pf_eye == e[0]) && pf_frame_r[e] && i_bind_pending[e];
    end
  end

  assign o_pf_valid = pf_valid_r && i_rst_n;
  assign o_pf = pf_r;

`ifndef SYNTHESIS
  logic [NUM_EYES-1:0] retire_backlog_ok;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      retire_backlog_ok[e] = !(i_retire_valid && !i_retire.be && i_retire.last
                               && (i_retire.eye == e[0]))
                             || (backlog_now[e] >= BACKLOG_W'(live_count(i_retire.live_quads)));
    end
  end

  a_pf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pf_valid && !i_pf_ready) |=> (o_pf_valid && $stable(
      o_pf
  )));
  a_pose_flip_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pose_flip));
  a_bind_flip_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bind_flip));
  a_rt_gen_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen == (i_adv && i_rt_unit));
  a_rt_gen_quads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen |-> (i_gen_quads == i_rt_quads));
  a_backlog_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_backlog_ok == '1);

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye_check
    a_pf_done_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_done[e] |-> (pf_state_r[e] == PF_SENT));
    a_untaken_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_quad_taken[e] |-> (untaken_r[e] != '0));
    a_skip_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skip[e] |-> (skip_count_r[e] != SKIP_MAX));
    a_skip_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(skip[e] && grant[e]));
  end
`endif

endmodule
