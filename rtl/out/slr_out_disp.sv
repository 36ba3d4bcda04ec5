// Display output of one eye

module slr_out_disp
  import slr_pkg::*;
  import slr_out_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic       [    COORD_W-1:0] i_width,
    input  logic       [    COORD_W-1:0] i_height,
    input  logic                         i_sbs,
    input  logic                         i_secure,
    input  logic       [      PIX_W-1:0] i_underrun_color,
    input  logic       [     SLOT_W-1:0] i_start_lines,
    input  logic                         i_rows_valid,
    output logic                         o_rows_ready,
    input  sharp_out_t                   i_rows,
    output logic                         o_first_ready,
    input  logic                         i_peer_first_ready,
    output logic                         o_tvalid,
    input  logic                         i_tready,
    output logic       [AXIS_DATA_W-1:0] o_tdata,
    output logic                         o_tuser,
    output logic                         o_tlast,
    output logic       [    GLINE_W-1:0] o_lines_consumed,
    output logic                         o_quad_taken,
    output logic                         o_underrun_evt,
    output logic                         o_frame_done_evt,
    output logic                         o_lead_low
);

  localparam int ROOM_W = GLINE_W + 1;
  localparam int BLANK_W = 16;
  localparam logic [BLANK_W-1:0] BLANK_MARGIN = BLANK_W'(2);
  localparam int TIME_W = 16;

  // line geometry
  logic     [         BEAT_W-1:0]                       line_beats_r;
  logic     [         BEAT_W-1:0]                       last_index_r;

  // write side
  logic     [        GLINE_W-1:0]                       wbase_r;
  logic     [        GLINE_W-1:0]                       row_offset_r;
  logic     [        GLINE_W-1:0]                       offset_step;
  logic     [                1:0][         GLINE_W-1:0] row_line;
  logic     [                1:0][         GLINE_W-1:0] row_dist;
  logic     [                1:0]                       row_room;
  logic     [                1:0][          ROOM_W-1:0] room_r;
  logic     [                1:0][          ROOM_W-1:0] room_base;
  logic     [                1:0][          ROOM_W-1:0] room_nxt;
  logic     [                1:0]                       room_all_r;
  logic     [                1:0]                       room_none_r;
  logic     [                1:0][         COORD_W-1:0] room_limit_r;
  logic     [                1:0]                       row_late;
  logic     [                1:0]                       row_we;
  logic     [         BEAT_W-1:0]                       in_beat;
  logic                                                 rows_take;
  logic     [                1:0]                       lf_we;
  logic     [                1:0][       LF_ADDR_W-1:0] lf_waddr;
  logic     [                1:0][$bits(lf_word_t)-1:0] lf_wdata;
  logic     [                1:0]                       lf_re;
  logic     [      LF_ADDR_W-1:0]                       lf_raddr;
  logic     [                1:0][$bits(lf_word_t)-1:0] lf_rdata;
  logic     [LINE_FIFO_LINES-1:0][          BEAT_W-1:0] written_r;

  // send side
  lf_pos_t                                              send_r;
  logic     [        COORD_W-1:0]                       send_fl_r;
  logic                                                 in_frame_r;
  logic                                                 last_beat;
  logic                                                 last_line;
  logic                                                 have;
  logic                                                 fire;
  logic                                                 fill;
  logic                                                 pass_empty;
  logic                                                 consume;
  logic                                                 beat_fill;
  logic                                                 shown_r;
  logic                                                 shown_fill_r;
  logic     [    AXIS_DATA_W-1:0]                       shown_data_r;
  logic     [    AXIS_DATA_W-1:0]                       live_data;
  lf_word_t                                             head_word;
  lf_word_t                                             landing;
  logic                                                 underrun_r;
  logic                                                 quad_taken_r;
  logic                                                 frame_done_r;
  logic                                                 primed;

  // line start
  logic                                                 gap_run_r;
  logic     [        BLANK_W-1:0]                       gap_r;
  logic     [        BLANK_W-1:0]                       remain_r;
  logic     [        BLANK_W-1:0]                       blank_r;
  logic                                                 line_wait;

  // prefetch
  lf_pos_t                                              rd_r;
  lf_pos_t                                              rd_next;
  lf_pos_t                                              rd_next2;
  lf_pos_t                                              cand;
  lf_pos_t                                              cand_next;
  logic                                                 avail_cur;
  logic                                                 avail_next;
  logic                                                 issue;
  logic                                                 inflight_r;
  logic                                                 inflight_odd_r;
  logic                                                 head_push;
  logic                                                 head_pop;
  logic                                                 head_valid;
  logic                                                 head_push_ready;
  lf_word_t                                             head_data;
  logic     [     HEAD_CNT_W-1:0]                       head_count;

  // lead floor
  logic                                                 line_end;
  logic                                                 send_done;
  logic                                                 next_done;
  logic                                                 started_r;
  logic     [         TIME_W-1:0]                       since_end_r;
  logic     [         TIME_W-1:0]                       line_time_r;
  logic                                                 line_timed_r;
  logic                                                 vblank_run_r;
  logic     [         TIME_W-1:0]                       vblank_count_r;
  logic     [         TIME_W-1:0]                       vblank_r;
  logic                                                 vblank_timed_r;
  logic     [         TIME_W-1:0]                       vblank_left_r;
  logic                                                 asked_r;
  logic                                                 asked;
  logic                                                 timed;
  logic                                                 blank_long;
  logic                                                 left_below_one;
  logic                                                 left_below_two;
  logic                                                 lead_low_nxt;
  logic                                                 lead_low_r;

  // Copy the line length into flops, so the panel width does not start the
  // send and room paths at the port. A width write reaches the output one
  // cycle later, or once a beat shown under a low tready is taken, so that
  // beat keeps its tlast.
  always_ff @(posedge i_clk) begin
    if (!(o_tvalid && !i_tready)) begin
      line_beats_r <= BEAT_W'(i_width >> 1);
      last_index_r <= BEAT_W'(i_width >> 1) - BEAT_W'(1);
    end
  end

  function automatic lf_pos_t pos_inc(lf_pos_t pos, logic [BEAT_W-1:0] last_index);
    lf_pos_t next;
    next = pos;
    if (pos.beat == last_index) begin
      next.beat = '0;
      next.line = pos.line + GLINE_W'(1);
    end else begin
      next.beat = pos.beat + BEAT_W'(1);
    end
    return next;
  endfunction

  // Compare without a carry chain: a is below b at the highest bit where
  // they differ.
  function automatic logic below(logic [COORD_W-1:0] a, logic [COORD_W-1:0] b);
    logic [COORD_W-1:0] same;
    logic [COORD_W-1:0] first;
    same = ~(a ^ b);
    for (int i = 0; i < COORD_W; i++) begin
      logic [COORD_W-1:0] above;
      above = ~((COORD_W'(2) << i) - COORD_W'(1));
      first[i] = !a[i] && b[i] && (&(same | ~above));
    end
    return |first;
  endfunction

  function automatic logic [LF_ADDR_W-1:0] lf_addr(lf_pos_t pos);
    return LF_ADDR_W'(pos.line[SLOT_W-1:1]) * LF_ADDR_W'(LINE_BEATS) + LF_ADDR_W'(pos.beat);
  endfunction

  // place each row of the beat against the send position
  assign in_beat = BEAT_W'(i_rows.x >> 1);

  // A row has room when its y is below the room count of its row, which is
  // kept as three flags so that the ready on the port is one compare deep.
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      row_line[r] = wbase_r + GLINE_W'(i_rows.y) - GLINE_W'(1) + GLINE_W'(r);
      row_dist[r] = GLINE_W'(i_rows.y) + row_offset_r + GLINE_W'(r);
      row_room[r] = !i_rows.row_valid[r] || room_all_r[r] ||
          (!room_none_r[r] && below(i_rows.y, room_limit_r[r]));
      row_late[r] = $signed(row_dist[r]) < 0 ||
          ((row_dist[r] == 0) &&
           ((in_beat < send_r.beat) || ((in_beat == send_r.beat) && pass_empty)));
    end
  end

  assign o_rows_ready = i_rst_n && (&row_room);
  assign rows_take = i_rows_valid && o_rows_ready;

  // Drop rows the output has already passed, including the beat it fills
  // in this very cycle, so a frame keeps its length after an underrun.
  always_comb begin
    lf_we = '0;
    lf_waddr = '0;
    lf_wdata = '0;
    for (int r = 0; r < 2; r++) begin
      lf_word_t word;
      lf_pos_t  pos;
      row_we[r] = rows_take && i_rows.row_valid[r] && !row_late[r];
      word.pix = i_rows.pix[2*r+:2];
      word.protect = i_rows.protect[2*r+:2];
      pos.line = row_line[r];
      pos.beat = in_beat;
      if (row_we[r]) begin
        lf_we[row_line[r][0]] = 1'b1;
        lf_waddr[row_line[r][0]] = lf_addr(pos);
        lf_wdata[row_line[r][0]] = word;
      end
    end
  end

  // Report each beat that carries a quad's upper row, so the scheduler
  // knows which of its quads the line FIFO has taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_taken_r <= 1'b0;
    end else begin
      quad_taken_r <= rows_take && i_rows.row_valid[1];
    end
  end

  assign o_quad_taken = quad_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbase_r <= '0;
    end else if (rows_take && i_rows.eof) begin
      wbase_r <= wbase_r + GLINE_W'(i_rows.y);
    end
  end

  // Track wbase_r - send_r.line - 1 in a register of its own, so the room
  // check between the sharpen output and o_rows_ready adds only the row.
  assign offset_step = row_offset_r - GLINE_W'(fire && last_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_offset_r <= '1;
    end else if (rows_take && i_rows.eof) begin
      row_offset_r <= offset_step + GLINE_W'(i_rows.y);
    end else begin
      row_offset_r <= offset_step;
    end
  end

  // Keep LINE_FIFO_LINES - r - row_offset_r for each row of a beat. Both
  // outcomes of the end of frame are worked out first, so the handshake
  // only picks one.
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      room_base[r] = (fire && last_beat) ? room_r[r] + ROOM_W'(1) : room_r[r];
      room_nxt[r]  = (rows_take && i_rows.eof) ? room_base[r] - ROOM_W'(i_rows.y) : room_base[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < 2; r++) begin
        room_r[r] <= ROOM_W'(LINE_FIFO_LINES + 1 - r);
        room_all_r[r] <= 1'b0;
        room_none_r[r] <= 1'b0;
        room_limit_r[r] <= COORD_W'(LINE_FIFO_LINES + 1 - r);
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        room_r[r] <= room_nxt[r];
        room_all_r[r] <= $signed(room_nxt[r]) > $signed(ROOM_W'((1 << COORD_W) - 1));
        room_none_r[r] <= $signed(room_nxt[r]) <= 0;
        room_limit_r[r] <= room_nxt[r][COORD_W-1:0];
      end
    end
  end

  // beats written per line slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (fire && last_beat) begin
        written_r[send_r.line[SLOT_W-1:0]] <= '0;
      end
      for (int r = 0; r < 2; r++) begin
        if (row_we[r]) begin
          written_r[row_line[r][SLOT_W-1:0]] <= in_beat + BEAT_W'(1);
        end
      end
    end
  end

  // even and odd line RAMs
  for (genvar q = 0; q < 2; q++) begin : g_lines
    slr_ram_1r1w #(
        .DEPTH(LF_DEPTH),
        .WIDTH($bits(lf_word_t))
    ) u_lines (
        .i_clk  (i_clk),
        .i_we   (lf_we[q]),
        .i_waddr(lf_waddr[q]),
        .i_wdata(lf_wdata[q]),
        .i_re   (lf_re[q]),
        .i_raddr(lf_raddr),
        .o_rdata(lf_rdata[q])
    );
  end

  // select the head beat: queued, landing from the RAM, or none
  assign landing = lf_word_t'(lf_rdata[inflight_odd_r]);
  assign have = head_valid || inflight_r;
  assign head_word = head_valid ? head_data : landing;
  assign last_beat = (send_r.beat == last_index_r);
  assign last_line = (send_fl_r == i_height - COORD_W'(1));

  // Hold a frame's first beat until its first i_start_lines lines are
  // complete, so the scan starts with the lead that the scheduler built.
  always_comb begin
    primed = 1'b1;
    for (int j = 0; j < LINE_FIFO_LINES - 2; j++) begin
      logic [SLOT_W-1:0] slot;
      slot = send_r.line[SLOT_W-1:0] + SLOT_W'(j);
      if ((j < int'(i_start_lines)) && (COORD_W'(j) < i_height)
          && (written_r[slot] != line_beats_r)) begin
        primed = 1'b0;
      end
    end
  end

  // A frame starts only on a real first beat. Once it has started, every
  // ready cycle sends a beat, filled with the underrun colour when the next
  // one is not here. A beat shown under a low tready stays shown through any
  // change of the layout, the lead target or the panel height.
  assign o_first_ready = !in_frame_r && have && primed;
  assign o_tvalid = i_rst_n && (shown_r || (in_frame_r && !line_wait)
                                || (o_first_ready && (!i_sbs || i_peer_first_ready)));
  assign fire = o_tvalid && i_tready;

  // Keep tvalid low at a line's first beat while it is missing, until two
  // cycles before the sink is due back from its blank. A fill shown earlier
  // would be held through the blank even when the beat lands in time. The
  // blank is the one the sink kept after the previous line, so a sink that
  // shortens it may find no beat at its first ready. Side-by-side outputs
  // keep tvalid together and show the beat at once.
  assign line_wait = gap_run_r && !have && !i_sbs && (remain_r != '0);

  // time the sink's blank from a line's last beat to its next ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_run_r <= 1'b0;
      gap_r <= '0;
      remain_r <= '0;
      blank_r <= '0;
    end else begin
      if (gap_run_r && i_tready) begin
        blank_r <= gap_r;
      end

      if (fire) begin
        gap_run_r <= last_beat && !last_line;
        gap_r <= '0;
        remain_r <= (blank_r > BLANK_MARGIN) ? blank_r - BLANK_MARGIN : '0;
      end else if (gap_run_r && i_tready) begin
        gap_run_r <= 1'b0;
      end else if (gap_run_r) begin
        if (gap_r != '1) begin
          gap_r <= gap_r + 1'b1;
        end
        if (remain_r != '0) begin
          remain_r <= remain_r - 1'b1;
        end
      end
    end
  end

  // A beat shown while tready is low is held until it is taken. A held fill
  // is sent as fill even when its pixels land meanwhile, and those pixels are
  // then read and dropped, so the stream stays stable.
  assign beat_fill = shown_r ? shown_fill_r : !have;
  assign fill = fire && beat_fill;
  assign pass_empty = fire && !have;
  assign consume = fire && have;

  always_comb begin
    live_data = '0;
    for (int p = 0; p < AXIS_PIX; p++) begin
      if (!have) begin
        live_data[p*PIX_W+:PIX_W] = i_underrun_color;
      end else if (head_word.protect[p] && !i_secure) begin
        live_data[p*PIX_W+:PIX_W] = '0;
      end else begin
        live_data[p*PIX_W+:PIX_W] = head_word.pix[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shown_r <= 1'b0;
      shown_fill_r <= 1'b0;
    end else begin
      shown_r <= o_tvalid && !i_tready;
      shown_fill_r <= beat_fill;
    end
  end

  always_ff @(posedge i_clk) begin
    shown_data_r <= o_tdata;
  end

  assign o_tdata = shown_r ? shown_data_r : live_data;

  assign o_tuser = !in_frame_r;
  assign o_tlast = last_beat;

  // advance the send position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r <= '0;
      send_fl_r <= '0;
      in_frame_r <= 1'b0;
      underrun_r <= 1'b0;
      frame_done_r <= 1'b0;
    end else begin
      underrun_r   <= fill;
      frame_done_r <= fire && last_beat && last_line;
      if (fire) begin
        send_r <= pos_inc(send_r, last_index_r);
        in_frame_r <= !(last_beat && last_line);
        if (last_beat) begin
          send_fl_r <= last_line ? '0 : send_fl_r + COORD_W'(1);
        end
      end
    end
  end

  // Prefetch ahead of the send position. A beat passed with nothing read
  // skips its position in the same cycle, so the read after an underrun is
  // not late too.
  assign rd_next = pos_inc(rd_r, last_index_r);
  assign rd_next2 = pos_inc(rd_next, last_index_r);
  assign avail_cur = rd_r.beat < written_r[rd_r.line[SLOT_W-1:0]];
  assign avail_next = rd_next.beat < written_r[rd_next.line[SLOT_W-1:0]];
  assign cand = pass_empty ? rd_next : rd_r;
  assign cand_next = pass_empty ? rd_next2 : rd_next;
  assign issue = i_rst_n && (head_count + HEAD_CNT_W'(inflight_r) < HEAD_CNT_W'(HEAD_DEPTH))
                 && (pass_empty ? avail_next : avail_cur);
  assign lf_raddr = lf_addr(cand);

  always_comb begin
    lf_re = '0;
    lf_re[cand.line[0]] = issue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r <= '0;
      inflight_r <= 1'b0;
      inflight_odd_r <= 1'b0;
    end else begin
      inflight_r <= issue;
      if (issue) begin
        inflight_odd_r <= cand.line[0];
        rd_r <= cand_next;
      end else if (pass_empty) begin
        rd_r <= rd_next;
      end
    end
  end

  // beats read ahead of the output
  assign head_pop  = consume && head_valid;
  assign head_push = inflight_r && !(consume && !head_valid);

  slr_fifo #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH($bits(lf_word_t))
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_push),
      .o_ready(head_push_ready),
      .i_data (landing),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_data),
      .o_count(head_count)
  );

  // complete lines at the send position
  assign line_end  = fire && last_beat;
  assign send_done = (written_r[send_r.line[SLOT_W-1:0]] == line_beats_r);
  assign next_done = (written_r[send_r.line[SLOT_W-1:0] + SLOT_W'(1)] == line_beats_r);

  // note the first beat and time each line of a frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      since_end_r <= '1;
      line_time_r <= '1;
      line_timed_r <= 1'b0;
    end else begin
      if (fire) begin
        started_r <= 1'b1;
      end

      if (line_end) begin
        since_end_r <= TIME_W'(1);
      end else if (since_end_r != '1) begin
        since_end_r <= since_end_r + 1'b1;
      end

      if (line_end && (send_fl_r != '0)) begin
        line_time_r <= since_end_r;
        line_timed_r <= 1'b1;
      end
    end
  end

  // time the vertical blank from a frame's last beat to the sink's next ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vblank_run_r <= 1'b0;
      vblank_count_r <= '0;
      vblank_r <= '0;
      vblank_timed_r <= 1'b0;
      vblank_left_r <= '0;
      asked_r <= 1'b0;
    end else if (line_end && last_line) begin
      vblank_run_r <= 1'b1;
      vblank_count_r <= '0;
      vblank_left_r <= vblank_r;
      asked_r <= 1'b0;
    end else if (!in_frame_r && i_tready) begin
      asked_r <= 1'b1;
      if (vblank_run_r) begin
        vblank_run_r <= 1'b0;
        vblank_r <= vblank_count_r;
        vblank_timed_r <= 1'b1;
      end
    end else if (!in_frame_r) begin
      if (vblank_count_r != '1) begin
        vblank_count_r <= vblank_count_r + 1'b1;
      end
      if (vblank_left_r != '0) begin
        vblank_left_r <= vblank_left_r - 1'b1;
      end
    end
  end

  // Before a first beat the lead is the time left in the blank plus one line
  // time for each complete line. Once the sink asks for the beat no time is
  // left, even when the blank ended earlier than the one timed.
  assign asked = asked_r || i_tready;
  assign timed = line_timed_r && vblank_timed_r;
  assign blank_long = !timed || (vblank_r >= line_time_r);
  assign left_below_one = (vblank_left_r < line_time_r);
  assign left_below_two = ({1'b0, vblank_left_r} < {line_time_r, 1'b0});

  // The first frame after reset waits for its first lines with no deadline,
  // so the flag stays low until its first beat. On a frame's last line the
  // next line is not due before the vertical blank ends.
  always_comb begin
    if (!i_enable) begin
      lead_low_nxt = 1'b0;
    end else if (in_frame_r) begin
      lead_low_nxt = !send_done || !(next_done || (last_line && blank_long));
    end else if (!started_r) begin
      lead_low_nxt = 1'b0;
    end else if (asked) begin
      lead_low_nxt = !(send_done && next_done);
    end else if (timed) begin
      lead_low_nxt = send_done ? (!next_done && left_below_one) : left_below_two;
    end else begin
      lead_low_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_low_r <= 1'b0;
    end else begin
      lead_low_r <= lead_low_nxt;
    end
  end

  assign o_lead_low = lead_low_r;

  assign o_lines_consumed = send_r.line;
  assign o_underrun_evt   = underrun_r;
  assign o_frame_done_evt = frame_done_r;

`ifndef SYNTHESIS
  logic [1:0] room_ref;
  // read only by the skip placement property
  /* verilator lint_off UNUSEDSIGNAL */
  logic pair_known_r;
  logic [GLINE_W-1:0] pair_line_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair_start;

  // line of the upper row of the last row pair, to place rows after a skip
  assign pair_start = rows_take && i_rows.row_valid[1] && (in_beat == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_known_r <= 1'b0;
      pair_line_r  <= '0;
    end else if (pair_start) begin
      pair_known_r <= 1'b1;
      pair_line_r  <= row_line[1];
    end
  end

  // the room check as the line distance gives it
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      room_ref[r] = !i_rows.row_valid[r] ||
          ($signed(row_dist[r]) < $signed(GLINE_W'(LINE_FIFO_LINES)));
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_tvalid || o_rows_ready));
  a_row_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_offset_r == wbase_r - send_r.line - GLINE_W'(1));
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_r[0][GLINE_W-1:0] == GLINE_W'(LINE_FIFO_LINES) - row_offset_r);
  a_room_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rows_ready == (&room_ref));
  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> head_push_ready);
  a_fill_at_read_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_empty |-> (rd_r == send_r));
  a_wait_at_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_wait |-> (in_frame_r && (send_r.beat == '0) && !have));
  a_first_never_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire && !in_frame_r) |-> have);
  a_rows_one_per_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_we == 2'b11) |-> (row_line[0][0] != row_line[1][0]));
  a_no_write_to_freed_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fire && last_beat) |-> !((row_we[0] && row_line[0][SLOT_W-1:0] == send_r.line[SLOT_W-1:0])
                           || (row_we[1] && row_line[1][SLOT_W-1:0] == send_r.line[SLOT_W-1:0])));
  a_read_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ((cand.line - send_r.line) < GLINE_W'(2)));
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> (o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  )));
  a_lead_low_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> !o_lead_low);
  a_lead_low_cold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started_r |=> !o_lead_low);
  a_lead_low_two_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_frame_r && send_done && next_done) |=> !o_lead_low);
  a_rows_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rows_valid && !o_rows_ready) |=> (i_rows_valid && $stable(
      i_rows
  )));
`endif

endmodule
