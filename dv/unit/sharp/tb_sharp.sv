// Sharpen unit testbench

module tb_sharp;

  import slr_pkg::*;

  localparam int MAX_W = 64;
  localparam int MAX_H = 32;
  localparam int SLOTS = 4;
  localparam int WATCHDOG = 400000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  sharp_cfg_t               cfg;
  logic       [COORD_W-1:0] width;
  logic       [COORD_W-1:0] height;
  logic                     in_valid;
  logic                     in_ready;
  rt_quad_t                 in_quad;
  logic                     out_valid;
  logic                     out_ready;
  sharp_out_t               out_beat;

  // per-frame stimulus and settings, kept until the frame is checked
  longint                   img               [SLOTS] [MAX_H] [MAX_W];
  bit                       prot              [SLOTS] [MAX_H] [MAX_W];
  int                       fw                [SLOTS];
  int                       fh                [SLOTS];
  sharp_cfg_t               fcfg              [SLOTS];
  int                       fskip             [SLOTS];
  int                       fskip_pairs       [SLOTS];
  int                       skip_beats;
  int                       seen              [MAX_H] [MAX_W];

  int                       frames_sent;
  int                       frames_checked;
  int                       errors;
  int                       beats;
  int                       pixels_checked;
  int                       sat_high;
  int                       sat_low;
  int                       prot_out;
  int                       ready_pct;
  int                       cycle;
  bit                       monitor_on;
  bit                       drive_now;
  bit                       was_reset;
  bit                       measure;
  int                       stalls;
  int                       measured_quads;
  int                       first_cycle_takes;

  always #5 clk = ~clk;

  slr_sharp u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_width    (width),
      .i_height   (height),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in       (in_quad),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out      (out_beat)
  );

  // plain 3x3 model from the sharpen arithmetic
  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : ((v > hi) ? hi : v);
  endfunction

  function automatic int coef(sharp_cfg_t c, int i, int j);
    logic signed [7:0] k;
    case (i * 3 + j)
      0: k = c.k00;
      1: k = c.k01;
      2: k = c.k02;
      3: k = c.k10;
      4: k = c.k11;
      5: k = c.k12;
      6: k = c.k20;
      7: k = c.k21;
      default: k = c.k22;
    endcase
    return int'(k);
  endfunction

  // composite channel c of a stimulus pixel, four fraction bits
  function automatic longint comp(longint v, int c);
    return (v >> (COMP_CH_W * c)) & ((longint'(1) << COMP_CH_W) - 1);
  endfunction

  // Rows above and below a run of skipped row pairs are edges, so each row
  // takes its neighbours from the part of the frame it lies in.
  function automatic int row_of(int s, int y, int i);
    int lo;
    int hi;
    lo = 0;
    hi = fh[s] - 1;
    if (fskip[s] >= 0) begin
      if (y < fskip[s]) begin
        hi = fskip[s] - 1;
      end else begin
        lo = fskip[s] + 2 * fskip_pairs[s];
      end
    end
    return clampi(y + i - 1, lo, hi);
  endfunction

  function automatic bit skipped_row(int s, int y);
    return (fskip[s] >= 0) && (y >= fskip[s]) && (y < fskip[s] + 2 * fskip_pairs[s]);
  endfunction

  function automatic int model_pixel(int s, int x, int y, output bit p);
    int result;
    p = 1'b0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        p |= prot[s][row_of(s, y, i)][clampi(x+j-1, 0, fw[s]-1)];
      end
    end
    result = 0;
    if (!fcfg[s].enable) begin
      p = prot[s][y][x];
      for (int ch = 0; ch < 3; ch++) begin
        result |= int'(clampi(int'((comp(img[s][y][x], ch) + 8) >> 4), 0, 1023)) << (10 * ch);
      end
      return result;
    end
    for (int ch = 0; ch < 3; ch++) begin
      longint sum;
      int sh;
      sum = 0;
      sh  = int'(fcfg[s].shift);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          longint d;
          d = comp(img[s][row_of(s, y, i)][clampi(x+j-1, 0, fw[s]-1)], ch);
          sum += longint'(coef(fcfg[s], i, j)) * d;
        end
      end
      sum += longint'(1) << (sh + 3);
      sum = sum >>> (sh + 4);
      if (sum < 0) begin
        sum = 0;
        sat_low++;
      end else if (sum > 1023) begin
        sum = 1023;
        sat_high++;
      end
      result |= int'(sum) << (10 * ch);
    end
    return result;
  endfunction

  // fill one frame slot
  task automatic make_frame(int s, int w, int h, sharp_cfg_t c, int prot_pct, int style);
    fw[s]   = w;
    fh[s]   = h;
    fcfg[s] = c;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        longint v;
        v = 0;
        for (int ch = 0; ch < 3; ch++) begin
          longint d;
          case (style)
            0: d = longint'($urandom_range(16368));
            1: d = ($urandom_range(1) != 0) ? 16368 : 0;
            default: d = ((x * (37 + 5 * ch) + y * (101 - 29 * ch)) * 7) % 16369;
          endcase
          v |= d << (COMP_CH_W * ch);
        end
        img[s][y][x]  = v;
        prot[s][y][x] = ($urandom_range(99) < prot_pct);
      end
    end
  endtask

  // send one frame as quads in row-pair raster order
  task automatic send_frame(int s, int gap_pct);
    for (int y = 0; y < fh[s]; y += 2) begin
      if (skipped_row(s, y)) continue;
      for (int x = 0; x < fw[s]; x += 2) begin
        while ($urandom_range(
            99
        ) < gap_pct) begin
          @(negedge clk);
          in_valid = 1'b0;
        end
        if (drive_now) begin
          drive_now = 1'b0;
        end else begin
          @(negedge clk);
        end
        if (x == 0 && y == 0) begin
          cfg = fcfg[s];
          width = COORD_W'(fw[s]);
          height = COORD_W'(fh[s]);
        end
        in_quad.x = COORD_W'(x);
        in_quad.y = COORD_W'(y);
        in_quad.pix[0] = COMP_PIX_W'(img[s][y][x]);
        in_quad.pix[1] = COMP_PIX_W'(img[s][y][x+1]);
        in_quad.pix[2] = COMP_PIX_W'(img[s][y+1][x]);
        in_quad.pix[3] = COMP_PIX_W'(img[s][y+1][x+1]);
        in_quad.protect = {prot[s][y+1][x+1], prot[s][y+1][x], prot[s][y][x+1], prot[s][y][x]};
        in_quad.sof = (x == 0) && (y == 0);
        in_quad.eol = (x == fw[s] - 2);
        in_quad.eof = (x == fw[s] - 2) && (y == fh[s] - 2);
        in_quad.skip = ((x == 0) && (fskip[s] >= 0) && (y == fskip[s] + 2 * fskip_pairs[s]))
                       ? SKIP_W'(fskip_pairs[s]) : '0;
        in_valid = 1'b1;
        #1;
        while (!in_ready) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    frames_sent++;
  endtask

  function automatic sharp_cfg_t kern(int k00, int k01, int k02, int k10, int k11, int k12, int k20,
                                      int k21, int k22, int sh, bit en);
    sharp_cfg_t c;
    c.k00 = 8'(k00);
    c.k01 = 8'(k01);
    c.k02 = 8'(k02);
    c.k10 = 8'(k10);
    c.k11 = 8'(k11);
    c.k12 = 8'(k12);
    c.k20 = 8'(k20);
    c.k21 = 8'(k21);
    c.k22 = 8'(k22);
    c.shift = 4'(sh);
    c.enable = en;
    return c;
  endfunction

  function automatic sharp_cfg_t kern_random();
    sharp_cfg_t c;
    c = sharp_cfg_t'({$urandom(), $urandom(), $urandom()});
    c.enable = 1'b1;
    return c;
  endfunction

  // Drive ready and check at the falling edge, so every handshake is
  // decided from values that hold until the next rising edge.
  always @(negedge clk) begin
    cycle = cycle + 1;
    out_ready = ($urandom_range(99) < ready_pct);
    #1;
    if (rst_n && was_reset) begin
      if (in_valid && in_ready) begin
        first_cycle_takes++;
      end else begin
        $display("ERROR: quad offered in the first cycle after reset was not taken");
        errors++;
      end
    end
    was_reset = !rst_n;
    if (measure && in_valid && !in_quad.sof) begin
      measured_quads += int'(in_ready);
      stalls += int'(!in_ready);
    end
    if (!rst_n) begin
      if (out_valid || in_ready) begin
        $display("ERROR: valid or ready high in reset");
        errors++;
      end
    end else if (monitor_on && out_valid && out_ready) begin
      int s;
      int w;
      int h;
      s = frames_checked % SLOTS;
      w = fw[s];
      h = fh[s];
      beats++;
      if (frames_checked >= frames_sent + 1) begin
        $display("ERROR: beat before its frame was sent");
        errors++;
      end
      if (out_beat.x[0] != 1'b0 || int'(out_beat.x) >= w) begin
        $display("ERROR: beat x %0d out of range", out_beat.x);
        errors++;
      end
      if (out_beat.row_valid == 2'b00
          || (out_beat.row_valid == 2'b10 && out_beat.y != 0
              && !(fskip[s] >= 0 && int'(out_beat.y) == fskip[s] + 2 * fskip_pairs[s]))
          || (out_beat.row_valid == 2'b01 && int'(out_beat.y) != h
              && !(fskip[s] >= 0 && int'(out_beat.y) == fskip[s]))
          || (out_beat.row_valid == 2'b11 && (out_beat.y[0] != 1'b0 || out_beat.y == 0
              || int'(out_beat.y) >= h))) begin
        $display("ERROR: row_valid %b with y %0d", out_beat.row_valid, out_beat.y);
        errors++;
      end else begin
        for (int r = 0; r < 2; r++) begin
          if (out_beat.row_valid[r]) begin
            int row;
            row = int'(out_beat.y) - 1 + r;
            for (int c = 0; c < 2; c++) begin
              int x;
              int expv;
              bit expp;
              x = int'(out_beat.x) + c;
              expv = model_pixel(s, x, row, expp);
              seen[row][x]++;
              pixels_checked++;
              if (expp) prot_out++;
              if (int'(out_beat.pix[2*r+c]) != expv || out_beat.protect[2*r+c] != expp) begin
                if (errors < 20) begin
                  $display("ERROR: frame %0d pixel (%0d,%0d) got %08x/%0b expected %08x/%0b",
                           frames_checked, x, row, out_beat.pix[2*r+c], out_beat.protect[2*r+c],
                           expv, expp);
                end
                errors++;
              end
            end
          end
        end
      end
      // the first beat after a skip carries the count, every other beat 0
      begin
        int want;
        want = (fskip[s] >= 0 && out_beat.x == 0 && out_beat.row_valid == 2'b10
                && int'(out_beat.y) == fskip[s] + 2 * fskip_pairs[s]) ? fskip_pairs[s] : 0;
        skip_beats += int'(want != 0);
        if (int'(out_beat.skip) != want) begin
          $display("ERROR: skip count %0d on beat x %0d y %0d, expected %0d", out_beat.skip,
                   out_beat.x, out_beat.y, want);
          errors++;
        end
      end
      if (out_beat.eof != (out_beat.row_valid == 2'b01 && int'(out_beat.y) == h
                           && int'(out_beat.x) == w - 2)) begin
        $display("ERROR: eof %0b on beat x %0d y %0d", out_beat.eof, out_beat.x, out_beat.y);
        errors++;
      end
      if (out_beat.eof) begin
        for (int y = 0; y < h; y++) begin
          for (int x = 0; x < w; x++) begin
            int times;
            times = skipped_row(s, y) ? 0 : 1;
            if (seen[y][x] != times) begin
              $display("ERROR: frame %0d pixel (%0d,%0d) seen %0d times", frames_checked, x, y,
                       seen[y][x]);
              errors++;
            end
            seen[y][x] = 0;
          end
        end
        $display("frame %0d checked: %0dx%0d enable %0b shift %0d, %0d beats so far, %0d errors",
                 frames_checked, w, h, fcfg[s].enable, fcfg[s].shift, beats, errors);
        frames_checked++;
      end
    end
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic run_frame(int w, int h, sharp_cfg_t c, int prot_pct, int style, int gap_pct,
                           int rdy, int skip = -1, int pairs = 1);
    int s;
    s = frames_sent % SLOTS;
    while (frames_sent - frames_checked >= SLOTS - 1) @(posedge clk);
    ready_pct = rdy;
    make_frame(s, w, h, c, prot_pct, style);
    fskip[s] = skip;
    fskip_pairs[s] = pairs;
    send_frame(s, gap_pct);
  endtask

  task automatic wait_checked();
    while (frames_checked < frames_sent) @(posedge clk);
  endtask

  initial begin
    void'($urandom(32'h5eed_0003));
    in_valid = 1'b0;
    in_quad = '0;
    skip_beats = 0;
    cfg = '0;
    width = '0;
    height = '0;
    ready_pct = 100;
    monitor_on = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;

    $display("identity with the stage disabled");
    run_frame(16, 8, kern(0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1'b0), 10, 0, 0, 100);
    run_frame(16, 8, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 3, 1'b0), 10, 0, 20, 60);
    $display("identity kernel with the stage enabled");
    run_frame(16, 8, kern(0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1'b1), 10, 0, 0, 100);
    $display("sharpening, shift 0, saturating both ways");
    run_frame(32, 16, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b1), 5, 0, 0, 100);
    run_frame(32, 16, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b1), 5, 1, 30, 50);
    $display("blur and sharpen, shift 4");
    run_frame(32, 16, kern(1, 2, 1, 2, 4, 2, 1, 2, 1, 4, 1'b1), 5, 0, 10, 70);
    run_frame(32, 16, kern(-1, -2, -1, -2, 28, -2, -1, -2, -1, 4, 1'b1), 5, 0, 0, 30);
    run_frame(32, 16, kern(-1, -2, -1, -2, 28, -2, -1, -2, -1, 4, 1'b1), 5, 2, 0, 100);
    $display("extreme coefficients");
    run_frame(16, 16, kern(127, 127, 127, 127, 127, 127, 127, 127, 127, 0, 1'b1), 0, 0, 0, 100);
    run_frame(16, 16, kern(-128, -128, -128, -128, -128, -128, -128, -128, -128, 0, 1'b1), 0, 0, 0,
              100);
    run_frame(16, 16, kern(-128, 127, -128, 127, 127, 127, -128, 127, -128, 15, 1'b1), 0, 1, 0,
              100);
    $display("edges with a position-coded image");
    run_frame(16, 8, kern(1, 2, 3, 4, 5, 6, 7, 8, 9, 5, 1'b1), 0, 2, 0, 100);
    run_frame(64, 32, kern(0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 1'b1), 0, 2, 0, 100);
    run_frame(64, 32, kern(0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 1'b1), 0, 2, 0, 100);
    $display("throughput, back-to-back frames with no backpressure");
    run_frame(64, 32, kern(1, -2, 1, -2, 8, -2, 1, -2, 1, 2, 1'b1), 5, 0, 0, 100);
    measure = 1'b1;
    run_frame(64, 32, kern(1, -2, 1, -2, 8, -2, 1, -2, 1, 2, 1'b1), 5, 0, 0, 100);
    measure = 1'b0;
    $display("%0d quads after the first took %0d stall cycles", measured_quads, stalls);
    if (stalls != 0 || measured_quads != 511) begin
      $display("ERROR: quads after the first of a frame must go at one per clock");
      errors++;
    end
    $display("protected windows");
    run_frame(32, 16, kern(0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1'b1), 2, 0, 0, 100);
    run_frame(32, 16, kern(0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1'b0), 30, 0, 0, 100);
    // The scheduler skips late row pairs other than a frame's first and last.
    // The rows on either side of a skip are edges, in colour and protection.
    $display("skipped row pairs, then whole frames");
    run_frame(32, 16, kern(-1, -2, -1, -2, 28, -2, -1, -2, -1, 4, 1'b1), 10, 0, 0, 100, 2);
    run_frame(32, 16, kern(1, 2, 1, 2, 4, 2, 1, 2, 1, 4, 1'b1), 10, 0, 20, 60, 8);
    run_frame(16, 8, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b1), 10, 0, 0, 100, 4);
    run_frame(32, 16, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b0), 10, 0, 0, 100, 12);
    run_frame(32, 16, kern(1, 2, 3, 4, 5, 6, 7, 8, 9, 5, 1'b1), 10, 2, 0, 100, 2, 3);
    run_frame(64, 32, kern(-1, -2, -1, -2, 28, -2, -1, -2, -1, 4, 1'b1), 20, 1, 30, 50, 4, 7);
    run_frame(32, 16, kern(0, 0, 0, 0, 0, 0, 0, 7, 0, 0, 1'b1), 30, 2, 0, 100, 6, 2);
    run_frame(32, 16, kern(0, 7, 0, 0, 0, 0, 0, 0, 0, 0, 1'b1), 30, 2, 10, 70, 4, 1);
    run_frame(32, 16, kern(-1, -2, -1, -2, 28, -2, -1, -2, -1, 4, 1'b1), 10, 0, 0, 100);
    run_frame(16, 8, kern(1, 2, 1, 2, 4, 2, 1, 2, 1, 4, 1'b1), 10, 0, 10, 80);
    $display("random kernels, sizes and backpressure");
    for (int n = 0; n < 24; n++) begin
      run_frame(16 * $urandom_range(1, 4), 2 * $urandom_range(1, 16), kern_random(), $urandom_range(
                10), $urandom_range(2), $urandom_range(40), $urandom_range(20, 100));
    end
    wait_checked();

    $display("reset in mid-frame, then a frame in the first cycle after reset");
    ready_pct = 60;
    fork
      run_frame(32, 16, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b1), 5, 0, 0, 60);
      begin
        repeat (70) @(negedge clk);
        monitor_on = 1'b0;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    for (int y = 0; y < MAX_H; y++) begin
      for (int x = 0; x < MAX_W; x++) begin
        seen[y][x] = 0;
      end
    end
    frames_sent = 0;
    frames_checked = 0;
    monitor_on = 1'b1;
    rst_n = 1'b1;
    drive_now = 1'b1;
    run_frame(32, 16, kern(1, 2, 1, 2, 4, 2, 1, 2, 1, 4, 1'b1), 5, 0, 0, 100);
    run_frame(16, 8, kern(-1, -1, -1, -1, 9, -1, -1, -1, -1, 0, 1'b1), 5, 0, 10, 80);
    wait_checked();

    $display("%0d pixels checked, %0d saturated high, %0d low, %0d protected", pixels_checked,
             sat_high, sat_low, prot_out);
    $display("%0d beats after skips carried their count", skip_beats);
    if (sat_high == 0 || sat_low == 0 || prot_out == 0 || pixels_checked < 10000
        || first_cycle_takes != 2 || skip_beats != 8) begin
      $display("ERROR: stimulus did not reach saturation, protection or volume");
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
