// Display output testbench

module tb_out_display;

  import slr_pkg::*;

  localparam int MAX_W = 64;
  localparam int MAX_H = 32;
  localparam int SLOTS = 4;
  localparam int WATCHDOG = 300000;
  localparam logic [PIX_W-1:0] FILL = 30'h1555_5755;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  glb_cfg_t                                   glb;
  logic       [NUM_EYES-1:0]                  rows_valid;
  logic       [NUM_EYES-1:0]                  rows_ready;
  sharp_out_t [NUM_EYES-1:0]                  rows;
  logic       [NUM_EYES-1:0]                  tvalid;
  logic       [NUM_EYES-1:0]                  tready;
  logic       [NUM_EYES-1:0][AXIS_DATA_W-1:0] tdata;
  logic       [NUM_EYES-1:0]                  tuser;
  logic       [NUM_EYES-1:0]                  tlast;
  logic       [NUM_EYES-1:0][           15:0] lines_consumed;
  logic       [NUM_EYES-1:0]                  underrun_evt;
  logic       [NUM_EYES-1:0]                  frame_done_evt;
  logic       [NUM_EYES-1:0]                  lead_low;
  logic                                       awvalid;
  logic                                       wvalid;
  logic                                       bready;
  logic                                       be_ready;
  logic       [ NUM_CTX-1:0]                  job_done;
  logic                                       err_valid;
  logic                                       idle;

  // stimulus images per eye and frame slot
  int                                         img              [NUM_EYES] [SLOTS][MAX_H][MAX_W];
  bit                                         prot             [NUM_EYES] [SLOTS][MAX_H][MAX_W];
  int                                         width;
  int                                         height;

  // sink timing and checker state per output
  int                                         hblank           [NUM_EYES];
  int                                         vblank;
  int                                         same_cycle_drops;
  int                                         same_cycle_last;
  int                                         jitter;
  bit                                         jitter_ok;
  int                                         hcnt             [NUM_EYES];
  int                                         vcnt             [NUM_EYES];
  int                                         out_frame        [NUM_EYES];
  int                                         out_line         [NUM_EYES];
  int                                         out_beat         [NUM_EYES];
  int                                         fills            [NUM_EYES];
  int                                         underruns        [NUM_EYES];
  int                                         frames_done      [NUM_EYES];
  int                                         beats            [NUM_EYES];
  int                                         blanked          [NUM_EYES];
  int                                         src_frame        [NUM_EYES];
  int                                         errors;
  int                                         cycle;
  int                                         total_beats;
  bit                                         run_sink;
  bit                                         was_reset;
  int                                         first_takes;
  bit                                         drive_now        [NUM_EYES];
  bit                                         skip_late;
  bit                                         skip_early;
  int                                         skipped          [NUM_EYES];
  bit                                         skip_map         [NUM_EYES] [SLOTS][MAX_H];
  int                                         skipped_fills    [NUM_EYES];
  bit                                         held             [NUM_EYES];
  logic       [AXIS_DATA_W-1:0]               held_data        [NUM_EYES];
  logic                                       held_user        [NUM_EYES];
  logic                                       held_last        [NUM_EYES];
  int                                         held_fills;
  int                                         line_waits;
  int                                         held_real;
  int                                         changes;
  int                                         stall_row;
  bit                                         sink_pause;
  bit                                         sbs_apart;
  int                                         stall_frame;

  // lead floor model per output
  localparam int LEAD_RING = 64;
  localparam int TIME_MAX = 65535;
  localparam string LEAD_CASES[7] = '{
      "scan, send line incomplete",
      "scan, one line complete",
      "scan, two lines complete",
      "blank timed, lines missing, time left",
      "blank timed, lines missing, low",
      "blank not timed, not asked",
      "blank not timed, asked, low"
  };
  int                                         done_line        [NUM_EYES] [LEAD_RING];
  int                                         src_base         [NUM_EYES];
  bit                                         lead_expect      [NUM_EYES];
  bit                                         lead_started     [NUM_EYES];
  int                                         lead_prev_end    [NUM_EYES];
  int                                         lead_line_time   [NUM_EYES];
  bit                                         lead_line_timed  [NUM_EYES];
  bit                                         lead_vrun        [NUM_EYES];
  int                                         lead_vgap        [NUM_EYES];
  int                                         lead_vblank      [NUM_EYES];
  bit                                         lead_vtimed      [NUM_EYES];
  int                                         lead_vleft       [NUM_EYES];
  bit                                         lead_asked       [NUM_EYES];
  bit                                         lead_check_on;
  int                                         lead_errors;
  int                                         lead_checks;
  int                                         lead_case        [string];

  always #5 clk = ~clk;

  slr_out u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_glb           (glb),
      .i_ctx_cfg       ('0),
      .i_job           ('0),
      .i_ctx_halted    ('0),
      .i_rows_valid    (rows_valid),
      .o_rows_ready    (rows_ready),
      .i_rows          (rows),
      .i_be_valid      (1'b0),
      .o_be_ready      (be_ready),
      .i_be            ('0),
      .o_disp_tvalid   (tvalid),
      .i_disp_tready   (tready),
      .o_disp_tdata    (tdata),
      .o_disp_tuser    (tuser),
      .o_disp_tlast    (tlast),
      .o_awvalid       (awvalid),
      .i_awready       (1'b0),
      .o_awaddr        (),
      .o_awid          (),
      .o_awlen         (),
      .o_awsize        (),
      .o_awburst       (),
      .o_awprot        (),
      .o_awcache       (),
      .o_awuser        (),
      .o_wvalid        (wvalid),
      .i_wready        (1'b0),
      .o_wdata         (),
      .o_wstrb         (),
      .o_wlast         (),
      .i_bvalid        (1'b0),
      .o_bready        (bready),
      .i_bid           ('0),
      .i_bresp         ('0),
      .o_lines_consumed(lines_consumed),
      .o_underrun_evt  (underrun_evt),
      .o_frame_done_evt(frame_done_evt),
      .o_lead_low      (lead_low),
      .o_job_done      (job_done),
      .o_job_progress  (),
      .o_ctx_busy      (),
      .o_stage_free    (),
      .o_err_valid     (err_valid),
      .o_err           (),
      .o_idle          (idle)
  );

  // Pixels never have bit 9 set and the fill colour does, so a fill beat
  // can be told from data.
  task automatic make_frame(int e, int s);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        img[e][s][y][x]  = int'($urandom() & 32'h3fff_fdff);
        prot[e][s][y][x] = ($urandom_range(99) < 20);
      end
    end
  endtask

  // send rows in the order sharpen produces them
  task automatic send_beat(int e, int s, int y, int x, logic [1:0] row_valid, bit eof, int rate,
                           int skip);
    while (!drive_now[e] && $urandom_range(
        99
    ) >= rate) begin
      @(negedge clk);
      rows_valid[e] = 1'b0;
    end
    if (drive_now[e]) begin
      drive_now[e] = 1'b0;
    end else begin
      @(negedge clk);
    end
    rows[e] = '0;
    rows[e].x = COORD_W'(x);
    rows[e].y = COORD_W'(y);
    rows[e].row_valid = row_valid;
    rows[e].eof = eof;
    rows[e].skip = SKIP_W'(skip);
    for (int r = 0; r < 2; r++) begin
      int line;
      line = y - 1 + r;
      if (row_valid[r]) begin
        for (int c = 0; c < 2; c++) begin
          rows[e].pix[2*r+c] = PIX_W'(img[e][s][line][x+c]);
          rows[e].protect[2*r+c] = prot[e][s][line][x+c];
        end
      end
    end
    rows_valid[e] = 1'b1;
    #2;
    while (!rows_ready[e]) begin
      @(negedge clk);
      #2;
    end
    @(posedge clk);
  endtask

  function automatic bit line_sent(int e, int f, int l);
    return (out_frame[e] > f) || (out_frame[e] == f && out_line[e] > l);
  endfunction

  // Row pairs other than a frame's first and last are skipped as the
  // sharpen sends them: the row above the skip goes alone as for a frame's
  // last row, and the next row pair starts alone with the skip count on its
  // first beat. With skip_late set a row pair is skipped once both its lines
  // have been sent, and with skip_early set the row pairs at lines 4 to 7 of
  // each frame are skipped before the sink reaches them.
  task automatic source(int e, int frames, int rate, int stall_frame, int stall_y, int stall_len);
    for (int f = 0; f < frames; f++) begin
      int s;
      int run;
      s = f % SLOTS;
      run = 0;
      while (src_frame[e] - frames_done[e] >= SLOTS - 1) @(negedge clk);
      make_frame(e, s);
      for (int y = 0; y < MAX_H; y++) begin
        skip_map[e][s][y] = 1'b0;
      end
      for (int y = 0; y <= height; y += 2) begin
        logic [1:0] rv;
        rv = (y == 0) ? 2'b10 : ((y == height) ? 2'b01 : 2'b11);
        if (f == stall_frame && y == stall_y) begin
          @(negedge clk);
          rows_valid[e] = 1'b0;
          repeat (stall_len) @(negedge clk);
        end
        if ((y >= 2) && (y <= height - 4) && (run < 7)
            && ((skip_late && line_sent(e, f, y + 1)) || (skip_early && (y == 4 || y == 6)))) begin
          if (run == 0) begin
            for (int x = 0; x < width; x += 2) begin
              send_beat(e, s, y, x, 2'b01, 1'b0, rate, 0);
            end
          end
          skipped[e]++;
          skip_map[e][s][y] = 1'b1;
          skip_map[e][s][y+1] = 1'b1;
          run++;
          continue;
        end
        if (run != 0) begin
          rv = 2'b10;
        end
        for (int x = 0; x < width; x += 2) begin
          send_beat(e, s, y, x, rv, (y == height) && (x == width - 2), rate, (x == 0) ? run : 0);
        end
        run = 0;
      end
      src_frame[e]++;
    end
    @(negedge clk);
    rows_valid[e] = 1'b0;
  endtask

  // panel timing and checks, decided at the falling edge
  always @(negedge clk) begin
    cycle = cycle + 1;
    for (int o = 0; o < NUM_EYES; o++) begin
      int t;
      t = (glb.layout_sbs) ? 0 : o;
      if (o == 0 || !glb.layout_sbs) begin
        jitter_ok = ($urandom_range(99) >= jitter);
      end
      tready[o] = run_sink && (vcnt[t] < height) && (hcnt[t] < width / 2) && jitter_ok
          && !sink_pause;
    end
    #1;
    if (!rst_n) begin
      if (tvalid != '0 || rows_ready != '0 || awvalid || wvalid || bready || be_ready) begin
        $display("ERROR: valid or ready high in reset");
        errors++;
      end
      for (int o = 0; o < NUM_EYES; o++) begin
        lead_reset(o);
      end
    end else begin
      for (int o = 0; o < NUM_EYES; o++) begin
        lead_predict(o);
      end
      if (was_reset) begin
        if (rows_valid[0] && rows_ready[0]) begin
          first_takes++;
        end else begin
          $display("ERROR: rows offered in the first cycle after reset were not taken");
          errors++;
        end
      end
      // A layout set mid-frame brings the outputs in step once both wait
      // at a frame's first beat and show it together or not at all.
      if (!glb.layout_sbs) begin
        sbs_apart = 1'b1;
      end else if (out_line[0] == 0 && out_beat[0] == 0 && out_line[1] == 0 && out_beat[1] == 0
                   && tvalid[0] == tvalid[1]) begin
        sbs_apart = 1'b0;
      end
      if (glb.layout_sbs && !sbs_apart && tvalid[0] != tvalid[1]) begin
        $display("ERROR: side-by-side tvalid differs at cycle %0d", cycle);
        errors++;
      end
      if (glb.layout_sbs && !sbs_apart && tvalid[0] && tready[0]
          && (out_line[0] != out_line[1] || out_beat[0] != out_beat[1] || !tready[1])) begin
        $display("ERROR: side-by-side outputs at different positions");
        errors++;
      end
      // Within a frame tvalid may be low only while tready is low, at a line
      // start. The jittery sink moves its blank, so it is not checked there.
      for (int o = 0; o < NUM_EYES; o++) begin
        if (!tvalid[o] && (out_line[o] != 0 || out_beat[o] != 0) && run_sink) begin
          if (tready[o] && jitter == 0) begin
            $display("ERROR: output %0d offered no beat to a ready sink at line %0d beat %0d", o,
                     out_line[o], out_beat[o]);
            errors++;
          end else if (!tready[o]) begin
            line_waits++;
          end
        end
      end

      // a beat shown while tready is low holds until it is taken, fills included
      for (int o = 0; o < NUM_EYES; o++) begin
        if (held[o]) begin
          if (!tvalid[o] || tdata[o] != held_data[o] || tuser[o] != held_user[o]
              || tlast[o] != held_last[o]) begin
            $display("ERROR: output %0d beat changed before it was taken at cycle %0d", o, cycle);
            errors++;
          end
        end
        held[o] = tvalid[o] && !tready[o];
        if (held[o]) begin
          held_data[o] = tdata[o];
          held_user[o] = tuser[o];
          held_last[o] = tlast[o];
          if (tdata[o][PIX_W-1:0] == FILL && tdata[o][2*PIX_W-1:PIX_W] == FILL) begin
            held_fills++;
          end else begin
            held_real++;
          end
        end
      end
      for (int o = 0; o < NUM_EYES; o++) begin
        if (rows_valid[o] && rows_ready[o] && tvalid[o] && tready[o]
            && int'(rows[o].x) / 2 == out_beat[o]
            && ((rows[o].row_valid[1] && int'(rows[o].y) == out_line[o])
                || (rows[o].row_valid[0] && int'(rows[o].y) - 1 == out_line[o]))) begin
          same_cycle_drops += int'(tdata[o][PIX_W-1:0] == FILL);
          same_cycle_last += int'(tdata[o][PIX_W-1:0] == FILL && tlast[o]);
        end
        underruns[o] += int'(underrun_evt[o]);
        frames_done[o] += int'(frame_done_evt[o]);
        if (tvalid[o] && tready[o]) begin
          lead_beat(o);
          check_beat(o);
        end
      end
      for (int o = 0; o < NUM_EYES; o++) begin
        lead_rows(o);
      end
    end
    was_reset = !rst_n;
    for (int o = 0; o < NUM_EYES; o++) begin
      if (run_sink) begin
        hcnt[o]++;
        if (hcnt[o] == width / 2 + hblank[o]) begin
          hcnt[o] = 0;
          vcnt[o] = (vcnt[o] == height + vblank - 1) ? 0 : vcnt[o] + 1;
        end
      end
    end
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // lead floor model

  function automatic bit line_complete(int o, int g);
    return done_line[o][g%LEAD_RING] == g;
  endfunction

  function automatic void lead_reset(int o);
    for (int i = 0; i < LEAD_RING; i++) begin
      done_line[o][i] = -1;
    end
    src_base[o] = 0;
    lead_expect[o] = 1'b0;
    lead_started[o] = 1'b0;
    lead_prev_end[o] = 0;
    lead_line_time[o] = TIME_MAX;
    lead_line_timed[o] = 1'b0;
    lead_vrun[o] = 1'b0;
    lead_vgap[o] = 0;
    lead_vblank[o] = 0;
    lead_vtimed[o] = 1'b0;
    lead_vleft[o] = 0;
    lead_asked[o] = 1'b0;
  endfunction

  function automatic void lead_count(string name);
    if (lead_case.exists(name)) begin
      lead_case[name]++;
    end else begin
      lead_case[name] = 1;
    end
  endfunction

  // Compare the flag with the value predicted in the cycle before, then
  // predict the next one from the lines complete before this cycle, the
  // send position and this cycle's tready. The output is behind when the
  // send line and the next one are not both complete, or before a frame's
  // first beat when the time left in the blank plus one line time for each
  // complete line is under two line times.
  function automatic void lead_predict(int o);
    int  g;
    bit  send_ok;
    bit  next_ok;
    bit  in_frame;
    bit  timed;
    bit  blank_long;
    bit  expect_low;
    g = out_frame[o] * height + out_line[o];
    send_ok = line_complete(o, g);
    next_ok = line_complete(o, g + 1);
    in_frame = (out_line[o] != 0) || (out_beat[o] != 0);
    timed = lead_line_timed[o] && lead_vtimed[o];
    blank_long = !timed || (lead_vblank[o] >= lead_line_time[o]);

    // check the flag against the last prediction
    if (lead_check_on) begin
      lead_checks++;
      if (lead_low[o] != lead_expect[o]) begin
        lead_errors++;
        if (lead_errors <= 10) begin
          $display("ERROR: output %0d lead floor flag %0b, expected %0b at cycle %0d (frame %0d line %0d beat %0d)",
                   o, lead_low[o], lead_expect[o], cycle, out_frame[o], out_line[o],
                   out_beat[o]);
        end
        errors++;
      end
    end

    // predict the flag after this cycle
    if (!(glb.engine_en && glb.eye_en[o])) begin
      expect_low = 1'b0;
    end else if (in_frame) begin
      expect_low = !send_ok || !(next_ok || (out_line[o] == height - 1 && blank_long));
      if (!send_ok) begin
        lead_count("scan, send line incomplete");
      end else if (!next_ok && !(out_line[o] == height - 1 && blank_long)) begin
        lead_count("scan, one line complete");
      end else if (!next_ok) begin
        lead_count("scan, last line before a long blank");
      end else begin
        lead_count("scan, two lines complete");
      end
    end else if (!lead_started[o]) begin
      expect_low = 1'b0;
      if (tready[o] && !(send_ok && next_ok)) begin
        lead_count("cold frame asked with lines missing");
      end
    end else if (lead_asked[o] || tready[o]) begin
      expect_low = !(send_ok && next_ok);
      if (!timed) begin
        lead_count(expect_low ? "blank not timed, asked, low" : "blank not timed, asked, lines there");
      end else begin
        lead_count(expect_low ? "blank timed, asked, low" : "blank timed, asked, lines there");
      end
    end else if (timed) begin
      if (send_ok) begin
        expect_low = !next_ok && (lead_vleft[o] < lead_line_time[o]);
      end else begin
        expect_low = lead_vleft[o] < 2 * lead_line_time[o];
      end
      if (!(send_ok && next_ok)) begin
        lead_count(expect_low ? "blank timed, lines missing, low" : "blank timed, lines missing, time left");
      end
    end else begin
      expect_low = 1'b0;
      lead_count("blank not timed, not asked");
    end
    lead_expect[o] = expect_low;

    // time the vertical blank as the sink keeps it
    if (!in_frame) begin
      if (tready[o]) begin
        lead_asked[o] = 1'b1;
        if (lead_vrun[o]) begin
          lead_vrun[o] = 1'b0;
          lead_vblank[o] = lead_vgap[o];
          lead_vtimed[o] = 1'b1;
        end
      end else begin
        lead_vgap[o] = (lead_vgap[o] < TIME_MAX) ? lead_vgap[o] + 1 : TIME_MAX;
        lead_vleft[o] = (lead_vleft[o] > 0) ? lead_vleft[o] - 1 : 0;
      end
    end
  endfunction

  // note a beat taken in this cycle, before the send position moves on
  function automatic void lead_beat(int o);
    lead_started[o] = 1'b1;
    if (out_beat[o] == width / 2 - 1) begin
      if (out_line[o] != 0) begin
        lead_line_time[o] = (cycle - lead_prev_end[o] < TIME_MAX) ? cycle - lead_prev_end[o]
                                                                  : TIME_MAX;
        lead_line_timed[o] = 1'b1;
      end
      lead_prev_end[o] = cycle;
      if (out_line[o] == height - 1) begin
        lead_vrun[o] = 1'b1;
        lead_vgap[o] = 0;
        lead_vleft[o] = lead_vblank[o];
        lead_asked[o] = 1'b0;
      end
    end
  endfunction

  // A line is complete once its last beat is written. A row whose beat the
  // output has taken, in this cycle or before, is dropped.
  function automatic void lead_rows(int o);
    int sent;
    if (!(rows_valid[o] && rows_ready[o])) begin
      return;
    end
    sent = (out_frame[o] * height + out_line[o]) * (width / 2) + out_beat[o];
    for (int r = 0; r < 2; r++) begin
      int g;
      g = src_base[o] + int'(rows[o].y) - 1 + r;
      if (rows[o].row_valid[r] && int'(rows[o].x) / 2 == width / 2 - 1
          && g * (width / 2) + int'(rows[o].x) / 2 >= sent) begin
        done_line[o][g%LEAD_RING] = g;
      end
    end
    if (rows[o].eof) begin
      src_base[o] += int'(rows[o].y);
    end
  endfunction

  task automatic check_beat(int o);
    int s;
    int f;
    int l;
    int k;
    logic [PIX_W-1:0] got[2];
    f = out_frame[o];
    l = out_line[o];
    k = out_beat[o];
    s = f % SLOTS;
    got[0] = tdata[o][PIX_W-1:0];
    got[1] = tdata[o][2*PIX_W-1:PIX_W];
    beats[o]++;
    total_beats++;
    if (tdata[o][AXIS_DATA_W-1:2*PIX_W] != '0) begin
      $display("ERROR: output %0d upper tdata bits set", o);
      errors++;
    end
    if (tuser[o] != (l == 0 && k == 0) || tlast[o] != (k == width / 2 - 1)) begin
      $display("ERROR: output %0d frame %0d line %0d beat %0d tuser %0b tlast %0b", o, f, l, k,
               tuser[o], tlast[o]);
      errors++;
    end
    if (skip_map[o][s][l] && !(got[0] == FILL && got[1] == FILL)) begin
      $display("ERROR: output %0d frame %0d skipped line %0d beat %0d not filled", o, f, l, k);
      errors++;
    end
    if (got[0] == FILL && got[1] == FILL) begin
      fills[o]++;
      skipped_fills[o] += int'(skip_map[o][s][l]);
      if (l == 0 && k == 0) begin
        $display("ERROR: output %0d filled the first beat of frame %0d", o, f);
        errors++;
      end
    end else begin
      for (int c = 0; c < 2; c++) begin
        logic [PIX_W-1:0] expv;
        bit               hide;
        hide = prot[o][s][l][2*k+c] && !glb.disp_secure;
        expv = hide ? '0 : PIX_W'(img[o][s][l][2*k+c]);
        blanked[o] += int'(hide);
        if (got[c] != expv) begin
          if (errors < 20) begin
            $display("ERROR: output %0d frame %0d pixel (%0d,%0d) got %08x expected %08x", o, f,
                     2 * k + c, l, got[c], expv);
          end
          errors++;
        end
      end
    end
    out_beat[o]++;
    if (out_beat[o] == width / 2) begin
      out_beat[o] = 0;
      out_line[o]++;
      if (out_line[o] == height) begin
        out_line[o] = 0;
        out_frame[o]++;
      end
    end
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    run_sink = 1'b0;
    rows_valid = '0;
    repeat (3) @(negedge clk);
    for (int o = 0; o < NUM_EYES; o++) begin
      hcnt[o] = 0;
      vcnt[o] = height;
      out_frame[o] = 0;
      out_line[o] = 0;
      out_beat[o] = 0;
      fills[o] = 0;
      underruns[o] = 0;
      frames_done[o] = 0;
      beats[o] = 0;
      blanked[o] = 0;
      src_frame[o] = 0;
      skipped[o] = 0;
      skipped_fills[o] = 0;
      held[o] = 1'b0;
      drive_now[o] = 1'b1;
    end
  endtask

  // Wait for output 0 to hold a beat under a low tready at the given line
  // start, a fill one if asked, then write the layout bit or the lead target
  // in the register update that follows, as a CSR write lands at a clock edge.
  task automatic change_under_held(int frame, int line, bit want_fill, int sbs, int lead);
    wait (!rst_n);
    wait (rst_n);
    forever begin
      @(negedge clk);
      #2;
      if (held[0] && out_frame[0] == frame && out_line[0] == line && out_beat[0] == 0
          && (!want_fill || held_data[0][PIX_W-1:0] == FILL)) begin
        break;
      end
    end
    @(posedge clk);
    #1;
    if (sbs >= 0) glb.layout_sbs = 1'(sbs);
    if (lead >= 0) glb.lead_target = 4'(lead);
    changes++;
    $display("  output 0 holds line %0d beat 0 of frame %0d at cycle %0d: sbs %0b, lead target %0d",
             line, frame, cycle, glb.layout_sbs, glb.lead_target);
  endtask

  // Widen the panel for three cycles while output 0 holds the last beat of
  // a line of the given frame and the sink pauses. The width is shared, so
  // output 1 must then be early in its line, where neither its send nor its
  // read position meets a line end under the wider panel.
  task automatic widen_under_held_last(int frame);
    wait (!rst_n);
    wait (rst_n);
    forever begin
      @(negedge clk);
      #2;
      if (held[0] && out_frame[0] == frame && out_beat[0] == width / 2 - 1 && tlast[0]
          && out_beat[1] <= width / 2 - 8) begin
        break;
      end
    end
    sink_pause = 1'b1;
    @(posedge clk);
    #1;
    glb.width = COORD_W'(width + 16);
    changes++;
    $display("  output 0 holds the last beat of line %0d of frame %0d at cycle %0d: width %0d",
             out_line[0], frame, cycle, glb.width);
    repeat (3) @(negedge clk);
    #2;
    glb.width = COORD_W'(width);
    sink_pause = 1'b0;
  endtask

  task automatic run_phase(string name, int w, int h, bit sbs, bit secure, int frames, int rate,
                           int stall_eye, int stall_len, int expect_fill);
    width  = w;
    height = h;
    reset_all();
    glb.width = COORD_W'(w);
    glb.height = COORD_W'(h);
    glb.layout_sbs = sbs;
    glb.disp_secure = secure;
    rst_n = 1'b1;
    run_sink = 1'b1;
    $display("phase %s: %0dx%0d sbs %0b secure %0b rate %0d%%", name, w, h, sbs, secure, rate);
    fork
      source(0, frames + 1, rate, (stall_eye == 0) ? stall_frame : -1, (stall_row < 0) ? h / 2 : stall_row,
             stall_len);
      source(1, frames + 1, rate, (stall_eye == 1) ? stall_frame : -1, (stall_row < 0) ? h / 2 : stall_row,
             stall_len);
      begin
        while (out_frame[0] < frames || out_frame[1] < frames) @(negedge clk);
        repeat (4) @(negedge clk);
      end
    join_any
    disable fork;

    // stop the sink so the last underrun events land before the counts are compared
    run_sink = 1'b0;
    repeat (3) @(negedge clk);
    for (int o = 0; o < NUM_EYES; o++) begin
      $display("  output %0d: %0d frames, %0d beats, %0d filled, %0d underrun events, %0d blanked",
               o, out_frame[o], beats[o], fills[o], underruns[o], blanked[o]);
      if (skip_late || skip_early) begin
        $display("  output %0d: %0d row pairs skipped, %0d beats of them filled", o, skipped[o],
                 skipped_fills[o]);
        if ((skip_early || o == stall_eye) && skipped[o] == 0) begin
          $display("ERROR: output %0d stalled but no row pair was skipped", o);
          errors++;
        end
        if (skip_early && skipped_fills[o] == 0) begin
          $display("ERROR: output %0d sent no skipped line", o);
          errors++;
        end
      end
      if (underruns[o] != fills[o]) begin
        $display("ERROR: output %0d underrun events %0d for %0d filled beats", o, underruns[o],
                 fills[o]);
        errors++;
      end
      if (frames_done[o] != out_frame[o]) begin
        $display("ERROR: output %0d frame done events %0d for %0d frames", o, frames_done[o],
                 out_frame[o]);
        errors++;
      end
      if (int'(lines_consumed[o]) != out_frame[o] * h + out_line[o]) begin
        $display("ERROR: output %0d lines consumed %0d, expected %0d", o, lines_consumed[o],
                 out_frame[o] * h + out_line[o]);
        errors++;
      end
      if ((expect_fill == 0 && fills[o] != 0) || (expect_fill == 1 && stall_eye == o
                                                  && fills[o] == 0)) begin
        $display("ERROR: output %0d filled %0d beats against expectation %0d", o, fills[o],
                 expect_fill);
        errors++;
      end
      if (!secure && blanked[o] == 0) begin
        $display("ERROR: output %0d had no protected pixel to blank", o);
        errors++;
      end
    end
  endtask

  initial begin
    void'($urandom(32'h0d15_0001));
    glb = '0;
    glb.engine_en = 1'b1;
    glb.eye_en = '1;
    stall_frame = 1;
    lead_check_on = 1'b1;
    lead_errors = 0;
    lead_checks = 0;
    skip_late = 1'b0;
    skip_early = 1'b0;
    held = '{default: 0};
    held_fills = 0;
    held_real = 0;
    line_waits = 0;
    changes = 0;
    stall_row = -1;
    sink_pause = 1'b0;
    sbs_apart = 1'b1;
    glb.underrun_color = FILL;
    rows = '0;
    rows_valid = '0;
    tready = '0;
    hblank[0] = 8;
    hblank[1] = 13;
    vblank = 6;
    width = 32;
    height = 16;

    run_phase("two panels, fast source", 32, 16, 1'b0, 1'b0, 3, 100, -1, 0, 0);
    run_phase("two panels, secure display", 32, 16, 1'b0, 1'b1, 3, 100, -1, 0, 0);
    run_phase("two panels, random source rate", 32, 16, 1'b0, 1'b0, 4, 75, -1, 0, 2);
    run_phase("two panels, eye 0 stalls", 32, 16, 1'b0, 1'b0, 3, 100, 0, 400, 1);
    run_phase("two panels, eye 1 stalls", 64, 32, 1'b0, 1'b0, 3, 90, 1, 900, 1);
    run_phase("side by side, fast source", 32, 16, 1'b1, 1'b0, 3, 100, -1, 0, 0);
    run_phase("side by side, eye 1 stalls", 32, 16, 1'b1, 1'b1, 3, 100, 1, 400, 1);
    run_phase("side by side, random rate", 64, 16, 1'b1, 1'b0, 3, 70, -1, 0, 2);

    skip_late = 1'b1;
    run_phase("two panels, eye 0 stalls, late row pairs skipped", 64, 32, 1'b0, 1'b0, 3, 100, 0,
              600, 1);
    run_phase("two panels, eye 1 stalls long, late row pairs skipped", 64, 32, 1'b0, 1'b1, 3, 80,
              1, 700, 1);
    run_phase("side by side, eye 0 stalls, late row pairs skipped", 64, 32, 1'b1, 1'b0, 3, 100, 0,
              900, 1);
    skip_late = 1'b0;
    skip_early = 1'b1;
    run_phase("two panels, row pairs skipped ahead of the sink", 32, 16, 1'b0, 1'b0, 3, 100, -1, 0,
              1);
    run_phase("side by side, row pairs skipped ahead of the sink", 64, 32, 1'b1, 1'b0, 3, 90, -1,
              0, 1);
    skip_early = 1'b0;

    // Register writes under a held beat. The sinks keep the same blank, so
    // output 1 keeps its timing when the layout changes.
    hblank[1]  = hblank[0];
    fork
      change_under_held(1, 16 / 2 - 1, 1'b1, 0, -1);
    join_none
    run_phase("side by side, layout cleared under a held fill", 32, 16, 1'b1, 1'b0, 3, 100, 0, 400,
              1);
    disable fork;

    // The first beat of frame 1 waits in the vertical blank with only line 0
    // complete, and the lead target then asks for four lines.
    stall_row = 2;
    fork
      change_under_held(1, 0, 1'b0, -1, 5);
    join_none
    run_phase("two panels, lead target raised under a held first beat", 32, 16, 1'b0, 1'b0, 3, 100,
              0, 400, 1);
    disable fork;
    glb.lead_target = '0;
    fork
      change_under_held(1, 0, 1'b0, -1, 5);
    join_none
    run_phase("side by side, lead target raised under a held first beat", 32, 16, 1'b1, 1'b0, 3,
              100, 0, 400, 1);
    disable fork;
    glb.lead_target = '0;

    // Output 0 holds the first beat of frame 1 while eye 1 has sent no row
    // of it, and the side-by-side layout is then set.
    stall_row = 0;
    fork
      change_under_held(1, 0, 1'b0, 1, -1);
    join_none
    run_phase("two panels, layout set under a held first beat", 32, 16, 1'b0, 1'b0, 3, 100, 1, 400,
              2);
    disable fork;
    stall_row = -1;
    hblank[1] = 13;

    // Frame 2 misses its first lines at the end of a timed vertical blank.
    stall_frame = 2;
    stall_row = 0;
    run_phase("two panels, eye 0 stalls before frame 2", 32, 16, 1'b0, 1'b0, 4, 100, 0, 400, 2);
    stall_row = 2;
    run_phase("two panels, eye 1 stalls on line 1 of frame 2", 32, 16, 1'b0, 1'b0, 4, 100, 1, 400,
              1);
    stall_frame = 1;
    stall_row = -1;

    // A sink that drops tready at random holds some last beats of a line.
    // The width written for three cycles moves the line ends, so the lead
    // floor flag is not compared in this phase.
    jitter = 20;
    lead_check_on = 1'b0;
    fork
      widen_under_held_last(1);
    join_none
    run_phase("two panels, jittery sink, width written under a held last beat", 32, 16, 1'b0, 1'b0,
              3, 100, -1, 0, 2);
    disable fork;
    lead_check_on = 1'b1;
    jitter = 0;
    if (changes != 5) begin
      $display("ERROR: %0d of 5 register writes found their held beat", changes);
      errors++;
    end

    // A source slower than a jittery sink keeps crossing the output position,
    // so rows often arrive in the very cycle their beat is filled. Each source
    // beat carries two lines, hence the low rates.
    jitter = 20;
    run_phase("two panels, slow source, jittery sink", 32, 16, 1'b0, 1'b0, 40, 22, -1, 0, 2);
    run_phase("side by side, slow source, jittery sink", 32, 16, 1'b1, 1'b1, 30, 20, -1, 0, 2);
    jitter = 0;

    $display("reset in mid-frame");
    width  = 32;
    height = 16;
    reset_all();
    glb.width = 12'd32;
    glb.height = 12'd16;
    glb.layout_sbs = 1'b0;
    rst_n = 1'b1;
    run_sink = 1'b1;
    fork
      source(0, 3, 100, -1, 0, 0);
      source(1, 3, 100, -1, 0, 0);
    join_none
    repeat (500) @(negedge clk);
    disable fork;
    run_phase("after reset", 32, 16, 1'b0, 1'b0, 2, 100, -1, 0, 0);

    $display("%0d beats checked, %0d first-cycle takes after reset", total_beats, first_takes);
    $display("%0d rows arrived in the cycle their beat was filled, %0d at a line end",
             same_cycle_drops, same_cycle_last);
    $display("%0d fill and %0d real cycles held while tready was low", held_fills, held_real);
    $display("%0d cycles with tvalid low at a line start within a frame", line_waits);
    $display("%0d lead floor flags compared, %0d wrong", lead_checks, lead_errors);
    foreach (lead_case[name]) begin
      $display("  lead floor case '%s': %0d cycles", name, lead_case[name]);
    end
    foreach (LEAD_CASES[i]) begin
      if (!lead_case.exists(LEAD_CASES[i])) begin
        $display("ERROR: lead floor case '%s' never seen", LEAD_CASES[i]);
        errors++;
      end
    end
    if (line_waits == 0) begin
      $display("ERROR: tvalid never waited at a line start");
      errors++;
    end
    if (held_fills == 0 || held_real == 0) begin
      $display("ERROR: no fill or no real beat was held under a low tready");
      errors++;
    end
    if (first_takes != 24 || same_cycle_last == 0) begin
      $display("ERROR: expected 24 first-cycle takes, saw %0d, and a same-cycle drop at a line end",
               first_takes);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
