// Writeback testbench

module tb_out_writeback;

  import slr_pkg::*;

  localparam int PANEL_W = 80;
  localparam int PANEL_H = 48;
  localparam int MAX_JOBS = 8;
  localparam int WATCHDOG = 200000;
  localparam int STALL_LIMIT = 2000;
  localparam int WRITE_CAP = 64;
  localparam logic [ADDR_W-1:0] DST_BASE = 40'h10_0000_0000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  glb_cfg_t                  glb;
  ctx_cfg_t [   NUM_CTX-1:0] ctx_cfg;
  job_t     [   NUM_CTX-1:0] job;
  logic     [   NUM_CTX-1:0] ctx_halted;
  logic                      be_valid;
  logic                      be_ready;
  be_quad_t                  be;
  logic     [  NUM_EYES-1:0] rows_ready;
  logic     [  NUM_EYES-1:0] tvalid;
  logic                      awvalid;
  logic                      awready;
  logic     [    ADDR_W-1:0] awaddr;
  logic     [  AXI_ID_W-1:0] awid;
  logic     [           7:0] awlen;
  logic     [           2:0] awsize;
  logic     [           1:0] awburst;
  logic     [           2:0] awprot;
  logic     [           3:0] awcache;
  logic     [     SID_W-1:0] awuser;
  logic                      wvalid;
  logic                      wready;
  logic     [AXI_DATA_W-1:0] wdata;
  logic     [AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic     [  AXI_ID_W-1:0] bid;
  logic     [           1:0] bresp;
  logic     [   NUM_CTX-1:0] job_done;
  logic     [   NUM_CTX-1:0] job_progress;
  logic     [   NUM_CTX-1:0] ctx_busy;
  logic     [   NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] stage_free;
  logic                      err_valid;
  bus_err_t                  err;
  logic                      idle;

  // jobs under test
  typedef struct {
    int     ctx;
    int     scale;
    int     fmt;
    bit     secure;
    bit     faulted;
    bit     halted;
    bit     all_quads;
    longint dst;
    int     pitch;
    int     dw;
    int     dh;
    int     tiles;
    int     bursts;
    int     sent_quads;
    int     quads;
    int     done_pulses;
    int     progress;
    int     bursts_seen;
  } job_rec_t;

  // source pixels kept apart from the records, which are copied often
  job_rec_t                  jobs            [MAX_JOBS];
  logic         [RGBA_W-1:0] job_pix         [MAX_JOBS] [PANEL_H][PANEL_W];
  bit                        job_prot        [MAX_JOBS] [PANEL_H][PANEL_W];
  int                        job_of_ctx      [ NUM_CTX];
  int                        num_jobs;

  // memory model
  byte unsigned              mem             [longint];
  int                        wr_count        [longint];
  longint                    err_lo;
  longint                    err_hi;
  logic         [       1:0] err_resp;
  int                        errors_injected;
  int                        errors_reported;
  int                        errors_planned;

  // write channel model state
  typedef struct {
    longint addr;
    int     id;
    int     beat;
  } aw_rec_t;

  typedef struct {
    int     ready_at;
    int     resp;
    longint addr;
  } b_rec_t;

  aw_rec_t aw_q         [      $];
  b_rec_t  b_q          [NUM_CTX] [$];
  int      outstanding  [NUM_CTX];
  int      aw_ready_pct;
  int      w_ready_pct;
  int      b_delay_max;
  int      hold_ctx;
  int      cycle;
  int      errors;
  bit      was_reset;
  int      first_takes;
  bit      drive_now;
  bit      b_taken;
  int      stall_cycles;
  int      stage_credit [NUM_CTX];
  int      hold_cycles  [NUM_CTX];
  int      refused;
  int      offered;
  bit      measure_on;
  int      measure_ctx;
  int      measure_cycles;
  int      measure_takes;

  always #5 clk = ~clk;

  slr_out u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_glb           (glb),
      .i_ctx_cfg       (ctx_cfg),
      .i_job           (job),
      .i_ctx_halted    (ctx_halted),
      .i_rows_valid    ('0),
      .o_rows_ready    (rows_ready),
      .i_rows          ('0),
      .i_be_valid      (be_valid),
      .o_be_ready      (be_ready),
      .i_be            (be),
      .o_disp_tvalid   (tvalid),
      .i_disp_tready   ('0),
      .o_disp_tdata    (),
      .o_disp_tuser    (),
      .o_disp_tlast    (),
      .o_awvalid       (awvalid),
      .i_awready       (awready),
      .o_awaddr        (awaddr),
      .o_awid          (awid),
      .o_awlen         (awlen),
      .o_awsize        (awsize),
      .o_awburst       (awburst),
      .o_awprot        (awprot),
      .o_awcache       (awcache),
      .o_awuser        (awuser),
      .o_wvalid        (wvalid),
      .i_wready        (wready),
      .o_wdata         (wdata),
      .o_wstrb         (wstrb),
      .o_wlast         (wlast),
      .i_bvalid        (bvalid),
      .o_bready        (bready),
      .i_bid           (bid),
      .i_bresp         (bresp),
      .o_lines_consumed(),
      .o_underrun_evt  (),
      .o_frame_done_evt(),
      .o_job_done      (job_done),
      .o_job_progress  (job_progress),
      .o_ctx_busy      (ctx_busy),
      .o_stage_free    (stage_free),
      .o_err_valid     (err_valid),
      .o_err           (err),
      .o_idle          (idle)
  );

  // expected texel from the writeback format rules
  function automatic logic [31:0] texel(int j, int x, int y);
    logic [RGBA_W-1:0] p;
    p = job_pix[j][y][x];
    if (job_prot[j][y][x] && !jobs[j].secure) begin
      return (jobs[j].fmt == 1) ? 32'hc000_0000 : 32'hff00_0000;
    end
    if (jobs[j].fmt == 1) begin
      return {2'b11, p[29:20], p[19:10], p[9:0]};
    end
    return {8'hff, p[29:22], p[19:12], p[9:2]};
  endfunction

  function automatic int new_job(int ctx, int scale, int fmt, bit secure, bit all_quads,
                                 int pitch_extra);
    int j;
    j = num_jobs++;
    jobs[j].ctx = ctx;
    jobs[j].scale = scale;
    jobs[j].fmt = fmt;
    jobs[j].secure = secure;
    jobs[j].faulted = 1'b0;
    jobs[j].halted = 1'b0;
    jobs[j].all_quads = all_quads;
    jobs[j].dw = PANEL_W >> scale;
    jobs[j].dh = int'(glb.height) >> scale;
    jobs[j].pitch = ((jobs[j].dw * 4 + 63) / 64 + pitch_extra) * 64;
    jobs[j].dst = longint'(DST_BASE) + longint'(j) * 64'h10_0000;
    jobs[j].tiles = ((jobs[j].dw + 15) / 16) * ((jobs[j].dh + 15) / 16);
    jobs[j].bursts = ((jobs[j].dw + 15) / 16) * jobs[j].dh;
    jobs[j].sent_quads = 0;
    jobs[j].done_pulses = 0;
    jobs[j].progress = 0;
    jobs[j].bursts_seen = 0;
    jobs[j].quads = 0;
    for (int y = 0; y < PANEL_H; y++) begin
      for (int x = 0; x < PANEL_W; x++) begin
        job_pix[j][y][x]  = {$urandom(), $urandom()};
        job_prot[j][y][x] = ($urandom_range(99) < 15);
      end
    end
    ctx_cfg[ctx].secure = secure;
    ctx_cfg[ctx].sid = SID_W'(8'h20 + ctx * 3);
    ctx_cfg[ctx].prot = secure ? 3'b001 : 3'b011;
    job[ctx].valid = 1'b1;
    job[ctx].scale = 2'(scale);
    job[ctx].fmt = fmt_e'(fmt);
    job[ctx].dst = ADDR_W'(jobs[j].dst);
    job[ctx].pitch = 24'(jobs[j].pitch);
    job[ctx].tag = TAG_W'(j);
    job_of_ctx[ctx] = j;
    return j;
  endfunction

  // quad k of a job in tile raster order, quads raster within the tile
  function automatic bit quad_at(int j, int k, output int qx, output int qy);
    int tiles_x;
    int tile;
    int q;
    tiles_x = (jobs[j].dw + 15) / 16;
    tile = k / 64;
    q = k % 64;
    qx = (tile % tiles_x) * 16 + (q % 8) * 2;
    qy = (tile / tiles_x) * 16 + (q / 8) * 2;
    return (qx < jobs[j].dw) && (qy < jobs[j].dh);
  endfunction

  function automatic int total_quads(int j);
    return ((jobs[j].dw + 15) / 16) * ((jobs[j].dh + 15) / 16) * 64;
  endfunction

  // next quad the job sends, skipping outside quads unless it sends them all
  function automatic int next_index(int j, int k);
    int qx;
    int qy;
    while (k < total_quads(j) && !jobs[j].all_quads && !quad_at(j, k, qx, qy)) k++;
    return k;
  endfunction

  // As the scheduler does, send a quad only with a staging entry for it.
  function automatic bit held_back(int c);
    return stage_credit[c] == 0;
  endfunction

  // drive quads of several jobs, interleaved at quad boundaries
  task automatic send_jobs(int list[$], int gap_pct);
    int pos[$];
    foreach (list[i]) pos.push_back(next_index(list[i], 0));
    forever begin
      int live[$];
      int waiting;
      int pick;
      int j;
      int qx;
      int qy;
      bit in_image;
      int nxt;
      waiting = 0;
      foreach (list[i]) begin
        if (pos[i] < total_quads(list[i])) begin
          if (held_back(jobs[list[i]].ctx)) waiting++;
          else live.push_back(i);
        end
      end
      if (live.size() == 0 && waiting == 0) break;
      if (live.size() == 0) begin
        @(negedge clk);
        be_valid = 1'b0;
        drive_now = 1'b0;
        continue;
      end
      pick = live[$urandom_range(live.size()-1)];
      j = list[pick];
      in_image = quad_at(j, pos[pick], qx, qy);
      nxt = next_index(j, pos[pick] + 1);
      while (!drive_now && $urandom_range(
          99
      ) < gap_pct) begin
        @(negedge clk);
        be_valid = 1'b0;
      end
      if (drive_now) begin
        drive_now = 1'b0;
      end else begin
        @(negedge clk);
      end
      if (held_back(jobs[j].ctx)) begin
        be_valid  = 1'b0;
        drive_now = 1'b1;
        continue;
      end
      be = '0;
      be.ctx = CTX_W'(jobs[j].ctx);
      be.tag = TAG_W'(j);
      be.x = COORD_W'(qx);
      be.y = COORD_W'(qy);
      be.eof = (nxt >= total_quads(j));
      for (int p = 0; p < NUM_PIX; p++) begin
        int px;
        int py;
        px = qx + p % 2;
        py = qy + p / 2;
        be.mask[p] = in_image;
        if (px < PANEL_W && py < PANEL_H) begin
          be.pix[p] = job_pix[j][py][px];
          be.protect[p] = job_prot[j][py][px];
        end
      end
      be_valid = 1'b1;
      #2;
      offered++;
      while (!be_ready) begin
        refused++;
        @(negedge clk);
        #2;
      end
      @(posedge clk);
      jobs[j].quads++;
      stage_credit[jobs[j].ctx]--;
      pos[pick] = nxt;
    end
    @(negedge clk);
    be_valid = 1'b0;
  endtask

  // AXI write slave, decided at the falling edge
  always @(negedge clk) begin
    cycle   = cycle + 1;
    awready = ($urandom_range(99) < aw_ready_pct);
    wready  = ($urandom_range(99) < w_ready_pct);
    if (b_taken) begin
      bvalid  = 1'b0;
      b_taken = 1'b0;
    end
    if (!bvalid) begin
      int order[$];
      // Empty the order first. It is a static variable of this block and
      // keeps the previous cycle's entries, which slows every cycle down.
      order.delete();
      for (int c = 0; c < NUM_CTX; c++) order.push_back(c);
      order.shuffle();
      foreach (order[i]) begin
        int c;
        c = order[i];
        if (!bvalid && b_q[c].size() > 0 && b_q[c][0].ready_at <= cycle) begin
          bvalid = 1'b1;
          bid = AXI_ID_W'(c);
          bresp = 2'(b_q[c][0].resp);
        end
      end
    end
    #1;
    if (!rst_n) begin
      if (awvalid || wvalid || bready || be_ready || tvalid != '0 || rows_ready != '0) begin
        $display("ERROR: valid or ready high in reset");
        errors++;
      end
    end else begin
      if (was_reset) begin
        if (be_valid && be_ready) begin
          first_takes++;
        end else begin
          $display("ERROR: quad offered in the first cycle after reset was not taken");
          errors++;
        end
      end
      if (awvalid && awready) take_aw();
      if (wvalid && wready) take_w();
      if (bvalid && bready) begin
        int c;
        c = int'(bid);
        void'(b_q[c].pop_front());
        outstanding[c]--;
        b_taken = 1'b1;
      end
      watch_events();
      check_progress();
      if (measure_on && hold_ctx >= 0 && held_back(hold_ctx)) begin
        measure_cycles++;
        if (be_valid && be_ready && int'(be.ctx) == measure_ctx) measure_takes++;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        stage_credit[c] += int'(stage_free[c]);
        if (stage_credit[c] > WB_STAGE_QUADS) begin
          $display("ERROR: context %0d got %0d staging entries back, more than it took", c,
                   stage_credit[c] - WB_STAGE_QUADS);
          errors++;
          stage_credit[c] = WB_STAGE_QUADS;
        end
        if (stage_credit[c] == 0) hold_cycles[c]++;
      end
    end
    was_reset = !rst_n;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // fail a job that makes no handshake for STALL_LIMIT cycles
  task automatic check_progress();
    bit pending;
    pending = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) if (job_of_ctx[c] >= 0) pending = 1'b1;
    if (!pending || (be_valid && be_ready) || (awvalid && awready) || (wvalid && wready)
        || (bvalid && bready)) begin
      stall_cycles = 0;
    end else begin
      stall_cycles++;
    end
    if (stall_cycles > STALL_LIMIT) begin
      $display("ERROR: no quad, address, data or response moved for %0d cycles at cycle %0d",
               stall_cycles, cycle);
      $display("  %0d bursts without all their data, quads offered %0b", aw_q.size(), be_valid);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic take_aw();
    aw_rec_t a;
    int c;
    int j;
    c = int'(awid);
    j = job_of_ctx[c%NUM_CTX];
    if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awcache != 4'b0011
        || awid >= AXI_ID_W'(NUM_CTX) || awaddr[5:0] != '0) begin
      $display("ERROR: burst fields len %0d size %0d burst %0d cache %0h id %0d addr %010h", awlen,
               awsize, awburst, awcache, awid, awaddr);
      errors++;
    end
    if (ctx_halted[c%NUM_CTX]) begin
      $display("ERROR: write address of halted context %0d", c);
      errors++;
    end
    if (awuser != ctx_cfg[c%NUM_CTX].sid || awprot != ctx_cfg[c%NUM_CTX].prot) begin
      $display("ERROR: context %0d burst with user %02h prot %0d", c, awuser, awprot);
      errors++;
    end
    a.addr = longint'(awaddr);
    a.id   = c;
    a.beat = 0;
    aw_q.push_back(a);
    outstanding[c%NUM_CTX]++;
    if (outstanding[c%NUM_CTX] > WRITE_CAP) begin
      $display("ERROR: context %0d has %0d bursts outstanding, over the write cap of %0d",
               c % NUM_CTX, outstanding[c%NUM_CTX], WRITE_CAP);
      errors++;
    end
    jobs[j].bursts_seen++;
  endtask

  task automatic take_w();
    if (aw_q.size() == 0) begin
      $display("ERROR: write data before its address");
      errors++;
      return;
    end
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (wstrb[b]) begin
        longint a;
        a = aw_q[0].addr + longint'(aw_q[0].beat * 32 + b);
        mem[a] = wdata[8*b+:8];
        if (wr_count.exists(a)) wr_count[a]++;
        else wr_count[a] = 1;
      end
    end
    if (wlast != (aw_q[0].beat == 1)) begin
      $display("ERROR: wlast %0b on beat %0d", wlast, aw_q[0].beat);
      errors++;
    end
    aw_q[0].beat++;
    if (aw_q[0].beat == 2) begin
      b_rec_t r;
      r.ready_at = cycle + $urandom_range(2, b_delay_max);
      if (aw_q[0].id == hold_ctx) r.ready_at = 32'h7fff_ffff;
      r.addr = aw_q[0].addr;
      r.resp = 0;
      if (aw_q[0].addr >= err_lo && aw_q[0].addr < err_hi) begin
        r.resp = int'(err_resp);
        errors_injected++;
      end
      if (b_q[aw_q[0].id].size() > 0 && b_q[aw_q[0].id][$].ready_at > r.ready_at) begin
        r.ready_at = b_q[aw_q[0].id][$].ready_at;
      end
      b_q[aw_q[0].id].push_back(r);
      void'(aw_q.pop_front());
    end
  endtask

  task automatic watch_events();
    for (int c = 0; c < NUM_CTX; c++) begin
      int j;
      j = job_of_ctx[c];
      if (job_done[c]) begin
        if (j < 0) begin
          $display("ERROR: job done on idle context %0d", c);
          errors++;
        end else begin
          jobs[j].done_pulses++;
          if (jobs[j].faulted) begin
            $display("ERROR: job %0d completed after an error response", j);
            errors++;
          end
          if (outstanding[c] != 0 || b_q[c].size() != 0 || jobs[j].bursts_seen != jobs[j].bursts) begin
            $display("ERROR: job %0d done with %0d responses owed, %0d of %0d bursts", j,
                     outstanding[c], jobs[j].bursts_seen, jobs[j].bursts);
            errors++;
          end
        end
      end
      if (job_progress[c] && j >= 0) begin
        jobs[j].progress++;
      end
    end
    if (err_valid) begin
      errors_reported++;
      if (!(longint'(err.addr) >= err_lo && longint'(err.addr) < err_hi)
          || err.resp != axi_resp_e'(err_resp)
          || job_of_ctx[err.ctx] < 0
          || err.addr[39:20] != ADDR_W'(jobs[job_of_ctx[err.ctx]].dst) >> 20) begin
        $display("ERROR: error report ctx %0d resp %0d addr %010h", err.ctx, err.resp, err.addr);
        errors++;
      end
    end
  endtask

  // compare the destination image byte by byte
  task automatic check_job(int j);
    int bad;
    int bytes;
    bad   = 0;
    bytes = 0;
    for (int y = 0; y < jobs[j].dh; y++) begin
      for (int x = 0; x < jobs[j].dw; x++) begin
        logic [31:0] expv;
        logic [31:0] got;
        longint a;
        int once;
        int untouched;
        expv = texel(j, x, y);
        a = jobs[j].dst + longint'(y) * jobs[j].pitch + longint'(x) * 4;
        once = 0;
        untouched = 0;
        got = '0;
        for (int b = 0; b < 4; b++) begin
          if (!mem.exists(a + b)) begin
            untouched++;
          end else begin
            got[8*b+:8] = mem[a+b];
            if (wr_count[a+b] == 1) once++;
          end
        end
        // a halted job leaves the rows it had not addressed unwritten
        if (jobs[j].halted && untouched == 4) begin
          continue;
        end
        if (once != 4 || got !== expv) begin
          if (bad < 5) begin
            $display("ERROR: job %0d pixel (%0d,%0d) got %08h expected %08h, %0d bytes written once",
                     j, x, y, got, expv, once);
          end
          bad++;
        end
      end
    end
    foreach (wr_count[a]) begin
      if (a >= jobs[j].dst && a < jobs[j].dst + 64'h10_0000) bytes++;
    end
    if (jobs[j].halted ? (bytes == 0 || bytes >= jobs[j].dw * jobs[j].dh * 4)
                       : (bytes != jobs[j].dw * jobs[j].dh * 4)) begin
      $display("ERROR: job %0d wrote %0d bytes, image has %0d", j, bytes,
               jobs[j].dw * jobs[j].dh * 4);
      bad++;
    end
    if (jobs[j].done_pulses != int'(!jobs[j].faulted)
        || (!jobs[j].halted && jobs[j].progress != jobs[j].tiles)) begin
      $display("ERROR: job %0d done pulses %0d, progress %0d of %0d tiles", j, jobs[j].done_pulses,
               jobs[j].progress, jobs[j].tiles);
      bad++;
    end
    errors += bad;
    $display("  job %0d ctx %0d scale %0d fmt %0d secure %0b faulted %0b: %0dx%0d, %0d quads, %0d bursts, %0s",
             j, jobs[j].ctx, jobs[j].scale, jobs[j].fmt, jobs[j].secure, jobs[j].faulted,
             jobs[j].dw, jobs[j].dh, jobs[j].quads, jobs[j].bursts_seen,
             (bad == 0) ? "image matches" : "MISMATCH");
  endtask

  // A faulted job never completes, so wait for its last response instead.
  // Each job's context then leaves it, as the ring does, which clears the
  // job's fields.
  // answer the burst of one tile row with an error
  task automatic plan_error(int j, int row, int tile_col, logic [1:0] resp);
    err_lo = jobs[j].dst + longint'(row) * jobs[j].pitch + longint'(tile_col) * 64;
    err_hi = err_lo + 64;
    err_resp = resp;
    jobs[j].faulted = 1'b1;
    errors_planned++;
  endtask

  // Halt a context once it has held every response slot for a while, as a
  // job watchdog would, then release its held responses after the other
  // jobs are done.
  task automatic halt_when_stuck(int c);
    int at_cap;
    at_cap = 0;
    while (at_cap < 300) begin
      @(negedge clk);
      at_cap = (outstanding[c] >= WRITE_CAP) ? at_cap + 1 : 0;
    end
    ctx_halted[c] = 1'b1;
    job[c].valid = 1'b0;
    $display("  context %0d halted at cycle %0d with %0d responses held", c, cycle, outstanding[c]);
  endtask

  task automatic release_held(int c);
    foreach (b_q[c][i]) b_q[c][i].ready_at = cycle + 2;
    hold_ctx = -1;
  endtask

  task automatic wait_jobs(int list[$]);
    bit busy;
    do begin
      @(negedge clk);
      busy = 1'b0;
      foreach (list[i]) begin
        int j;
        int c;
        j = list[i];
        c = jobs[j].ctx;
        if (jobs[j].halted) begin
          if (outstanding[c] != 0) busy = 1'b1;
        end else if (jobs[j].faulted) begin
          if (jobs[j].bursts_seen != jobs[j].bursts || outstanding[c] != 0) busy = 1'b1;
        end else if (jobs[j].done_pulses == 0) begin
          busy = 1'b1;
        end
      end
    end while (busy);
    repeat (20) @(negedge clk);
    foreach (list[i]) begin
      check_job(list[i]);
      job_of_ctx[jobs[list[i]].ctx] = -1;
      job[jobs[list[i]].ctx].valid = 1'b0;
    end
    @(negedge clk);
    if (hold_ctx < 0 && (!idle || ctx_busy != '0)) begin
      $display("ERROR: idle %0b busy %b after the jobs completed", idle, ctx_busy);
      errors++;
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    be_valid = 1'b0;
    bvalid = 1'b0;
    b_taken = 1'b0;
    stall_cycles = 0;
    aw_q.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      b_q[c].delete();
      outstanding[c] = 0;
      job_of_ctx[c]  = -1;
      stage_credit[c] = WB_STAGE_QUADS;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;
  endtask

  initial begin
    int list[$];
    int j;
    void'($urandom(32'h0b0b_0002));
    glb = '0;
    glb.width = COORD_W'(PANEL_W);
    glb.height = COORD_W'(PANEL_H);
    ctx_cfg = '0;
    job = '0;
    ctx_halted = '0;
    hold_ctx = -1;
    refused = 0;
    offered = 0;
    measure_on = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      stage_credit[c] = WB_STAGE_QUADS;
      hold_cycles[c] = 0;
    end
    be = '0;
    be_valid = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    num_jobs = 0;
    errors_planned = 0;
    err_lo = 0;
    err_hi = 0;
    err_resp = 2'b10;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 10;
    for (int c = 0; c < NUM_CTX; c++) job_of_ctx[c] = -1;
    reset_dut(4);

    $display("scale 1, RGBA8, every quad sent, no backpressure");
    j = new_job(1, 0, 0, 1'b0, 1'b1, 0);
    list = '{j};
    send_jobs(list, 0);
    wait_jobs(list);

    $display("two contexts interleaved, scales 1/2 and 1/4, with backpressure");
    aw_ready_pct = 60;
    w_ready_pct = 70;
    b_delay_max = 80;
    list = '{new_job(2, 1, 1, 1'b1, 1'b0, 1), new_job(5, 2, 0, 1'b0, 1'b1, 0)};
    send_jobs(list, 20);
    wait_jobs(list);

    $display("scale 1/8 with an error response, slow responses");
    b_delay_max = 300;
    j = new_job(3, 3, 1, 1'b0, 1'b0, 2);
    plan_error(j, 3, 0, 2'b10);
    list = '{j};
    send_jobs(list, 0);
    wait_jobs(list);
    j = new_job(4, 1, 0, 1'b1, 1'b1, 0);
    plan_error(j, 17, 1, 2'b11);
    list = '{j};
    send_jobs(list, 10);
    wait_jobs(list);

    $display("error on the last response of a job, next to two jobs that complete");
    aw_ready_pct = 70;
    w_ready_pct = 60;
    b_delay_max = 60;
    list = '{
        new_job(5, 2, 0, 1'b0, 1'b0, 0),
        new_job(2, 1, 1, 1'b1, 1'b1, 1),
        new_job(6, 3, 1, 1'b0, 1'b1, 0)
    };
    plan_error(list[0], jobs[list[0]].dh - 1, (jobs[list[0]].dw + 15) / 16 - 1, 2'b10);
    send_jobs(list, 10);
    wait_jobs(list);
    list = '{new_job(5, 0, 1, 1'b0, 1'b0, 0), new_job(7, 0, 0, 1'b0, 1'b0, 0)};
    plan_error(list[0], jobs[list[0]].dh - 1, (jobs[list[0]].dw + 15) / 16 - 1, 2'b11);
    send_jobs(list, 0);
    wait_jobs(list);
    err_lo = 0;
    err_hi = 0;

    $display("responses of one context held until it halts, the other context carries on");
    aw_ready_pct = 80;
    w_ready_pct = 80;
    b_delay_max = 40;
    begin
      int held;
      int running;
      held = new_job(1, 0, 0, 1'b0, 1'b1, 0);
      running = new_job(4, 1, 1, 1'b1, 1'b1, 0);
      jobs[held].faulted = 1'b1;
      jobs[held].halted = 1'b1;
      hold_ctx = 1;
      list = '{held, running};
      fork
        send_jobs(list, 0);
        halt_when_stuck(1);
      join
      list = '{running};
      wait_jobs(list);
      if (!ctx_halted[1] || outstanding[1] < WRITE_CAP) begin
        $display("ERROR: context 1 was not halted at its response cap");
        errors++;
      end
      release_held(1);
      list = '{held};
      wait_jobs(list);
      ctx_halted[1] = 1'b0;
    end

    $display("responses of one context held indefinitely, the other context at full rate");
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 10;
    for (int c = 0; c < NUM_CTX; c++) hold_cycles[c] = 0;
    begin
      int held;
      int running;
      held = new_job(3, 0, 1, 1'b0, 1'b1, 0);
      running = new_job(6, 0, 0, 1'b1, 1'b1, 0);
      jobs[held].faulted = 1'b1;
      jobs[held].halted = 1'b1;
      hold_ctx = 3;
      measure_ctx = 6;
      measure_cycles = 0;
      measure_takes = 0;
      measure_on = 1'b1;
      list = '{held, running};
      fork
        send_jobs(list, 0);
        begin
          wait (jobs[running].quads == total_quads(running));
          measure_on = 1'b0;
          wait (jobs[running].done_pulses != 0);
          $display("  context 6 done at cycle %0d, context 3 holds %0d responses, out of staging entries %0d cycles",
                   cycle, outstanding[3], hold_cycles[3]);
          if (outstanding[3] != WRITE_CAP || hold_cycles[3] == 0 || stage_credit[3] != 0) begin
            $display("ERROR: context 3 should be held at its write cap");
            errors++;
          end
          ctx_halted[3] = 1'b1;
          job[3].valid  = 1'b0;
        end
      join
      $display("  context 6 took %0d quads in %0d cycles while context 3 was held (bound: one a cycle)",
               measure_takes, measure_cycles);
      $display("  shared stream refused %0d of %0d quads offered (bound 0), context 6 held %0d cycles (bound 0)",
               refused, offered, hold_cycles[6]);
      if (measure_cycles < 100 || measure_takes != measure_cycles) begin
        $display("ERROR: context 6 did not run at one quad a cycle beside the held context");
        errors++;
      end
      if (refused != 0 || hold_cycles[6] != 0) begin
        $display("ERROR: the held context moved the shared stream or the other context");
        errors++;
      end
      list = '{running};
      wait_jobs(list);
      release_held(3);
      list = '{held};
      wait_jobs(list);
      ctx_halted[3] = 1'b0;
    end

    $display("three contexts, every scale mix, heavy backpressure");
    aw_ready_pct = 30;
    w_ready_pct = 40;
    b_delay_max = 150;
    list = '{
        new_job(6, 0, 1, 1'b0, 1'b0, 0),
        new_job(7, 3, 0, 1'b1, 1'b1, 1),
        new_job(0, 2, 1, 1'b0, 1'b0, 3)
    };
    send_jobs(list, 5);
    wait_jobs(list);

    $display("reset in mid-job, then a job from the first cycle after reset");
    aw_ready_pct = 80;
    w_ready_pct = 80;
    b_delay_max = 40;
    j = new_job(1, 0, 0, 1'b0, 1'b1, 0);
    list = '{j};
    fork
      send_jobs(list, 0);
      repeat (300) @(negedge clk);
    join_any
    disable fork;
    reset_dut(3);
    j = new_job(2, 1, 1, 1'b0, 1'b1, 0);
    list = '{j};
    send_jobs(list, 0);
    wait_jobs(list);

    // Panel heights are multiples of 16, so only a height outside the
    // specified range gives an odd destination height and a lone top row.
    $display("odd destination height from a 46-line panel at scale 1/2");
    glb.height = 12'd46;
    j = new_job(3, 1, 0, 1'b0, 1'b1, 0);
    list = '{j};
    send_jobs(list, 0);
    wait_jobs(list);
    glb.height = COORD_W'(PANEL_H);

    $display("%0d error responses injected, %0d reported", errors_injected, errors_reported);
    if (errors_injected != errors_planned || errors_reported != errors_injected) begin
      $display("ERROR: expected %0d reported error responses", errors_planned);
      errors++;
    end
    $display("%0d quads refused by the shared stream in the whole run (bound 0)", refused);
    if (refused != 0) begin
      errors++;
    end
    if (first_takes != 2) begin
      $display("ERROR: expected two first-cycle takes after reset, saw %0d", first_takes);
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
