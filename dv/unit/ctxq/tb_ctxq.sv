// Descriptor ring and context reset unit test

module tb_ctxq;

  import slr_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int PANEL_WIDTH = 1024;
  localparam longint unsigned RING_BASE = 40'h20_0000_0000;
  localparam longint unsigned DST_BASE = 40'h30_0000_0000;

  // a job as the descriptor that made it
  typedef struct {
    bit              eye;
    int              scale;
    int              fmt;
    longint unsigned dst;
    int              pitch;
    int              tag;
  } exp_job_t;

  // one descriptor fetch inside the memory model
  typedef struct {
    int              ctx;
    longint unsigned addr;
    int              tag;
    longint          due;
  } fetch_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ctx_cfg_t [NUM_CTX-1:0]  ctx_cfg;
  ring_cfg_t [NUM_CTX-1:0] ring;
  logic [NUM_CTX-1:0]      doorbell;
  logic                    rd_req_valid;
  logic                    rd_req_ready;
  rd_req_t                 rd_req;
  logic                    rd_rsp_valid;
  logic                    rd_rsp_ready;
  rd_rsp_t                 rd_rsp;
  job_t [NUM_CTX-1:0]      job;
  logic [NUM_CTX-1:0]      job_done;
  logic [NUM_CTX-1:0]      job_running;
  logic [NUM_CTX-1:0][15:0] ring_cons;
  logic [NUM_CTX-1:0]      job_done_evt;
  logic                    desc_err_valid;
  desc_err_t               desc_err;
  logic [NUM_CTX-1:0]      ctx_reset_req;
  logic [NUM_CTX-1:0]      ctx_halted;
  logic [NUM_CTX-1:0]      sched_busy;
  logic [NUM_CTX-1:0]      tcache_busy;
  logic [NUM_CTX-1:0]      rd_busy;
  logic [NUM_CTX-1:0]      wr_busy;
  logic [NUM_CTX-1:0]      ctx_drain;
  logic [NUM_CTX-1:0]      ctx_clear;
  logic [NUM_CTX-1:0]      reset_busy;
  logic [NUM_CTX-1:0]      reset_done_evt;

  slr_ctxq u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_ctx_cfg       (ctx_cfg),
    .i_ring          (ring),
    .i_doorbell      (doorbell),
    .i_width         (12'(PANEL_WIDTH)),
    .o_rd_req_valid  (rd_req_valid),
    .i_rd_req_ready  (rd_req_ready),
    .o_rd_req        (rd_req),
    .i_rd_rsp_valid  (rd_rsp_valid),
    .o_rd_rsp_ready  (rd_rsp_ready),
    .i_rd_rsp        (rd_rsp),
    .o_job           (job),
    .i_job_done      (job_done),
    .o_job_running   (job_running),
    .o_ring_cons     (ring_cons),
    .o_job_done_evt  (job_done_evt),
    .o_desc_err_valid(desc_err_valid),
    .o_desc_err      (desc_err),
    .i_ctx_reset_req (ctx_reset_req),
    .i_ctx_halted    (ctx_halted),
    .i_sched_busy    (sched_busy),
    .i_tcache_busy   (tcache_busy),
    .i_rd_busy       (rd_busy),
    .i_wr_busy       (wr_busy),
    .o_ctx_drain     (ctx_drain),
    .o_ctx_clear     (ctx_clear),
    .o_reset_busy    (reset_busy),
    .o_reset_done_evt(reset_done_evt)
  );

  always #1 clk = ~clk;

  longint   cycle = 0;
  int       errors = 0;
  exp_job_t expected[NUM_CTX][$];
  int       jobs_done[NUM_CTX];
  int       cons_model[NUM_CTX];
  int       prod[NUM_CTX];
  fetch_t   fetches[$];
  int       desc_errs_seen = 0;
  desc_err_t desc_err_expected[$];
  int       clears_seen[NUM_CTX];
  int       resets_done[NUM_CTX];
  int       job_delay[NUM_CTX];
  bit       job_seen[NUM_CTX];
  int       hold_busy[NUM_CTX];
  int       hold_rd[NUM_CTX];
  int       hold_wr[NUM_CTX];
  int       hold_cache[NUM_CTX];
  int       tcache_hold[NUM_CTX];
  bit       rsp_hold[NUM_CTX];
  int       fetch_count[NUM_CTX];
  int       rsp_beat = 0;
  int       rsp_index = -1;
  bit       mem_ready_random = 1'b1;
  bit       feeding = 1'b0;
  bit       feed_active = 1'b0;

  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  function automatic longint unsigned ring_base(int c);
    return RING_BASE + longint'(c) * 40'h10_0000;
  endfunction

  function automatic longint unsigned entry_addr(int c, int index);
    return ring_base(c) + 64 * (index % (1 << ring[c].size_log2));
  endfunction

  // write one descriptor; bad selects a broken field
  task automatic write_desc(int c, int index, exp_job_t j, string bad = "");
    longint unsigned a;
    int unsigned w[16];
    a = entry_addr(c, index);
    w = '{default: 0};
    w[0] = 32'(1) | (32'(j.eye) << 8) | (32'(j.scale) << 10) | (32'(j.fmt) << 12) | (32'(j.tag) << 16);
    w[1] = j.dst[31:0];
    w[2] = 32'(j.dst[39:32]);
    w[3] = 32'(j.pitch);
    case (bad)
      "kind": w[0][7:0] = 8'd2;
      "kind0": w[0][7:0] = 8'd0;
      "res_w0b9": w[0][9] = 1'b1;
      "res_w0b15": w[0][15] = 1'b1;
      "res_w2": w[2][20] = 1'b1;
      "res_w3": w[3][31] = 1'b1;
      "res_w5": w[5] = 32'h0000_0100;
      "res_w15": w[15] = 32'h8000_0000;
      "align_dst": w[1] = w[1] | 32'h20;
      "align_pitch": w[3] = w[3] + 32'd16;
      "size": w[3] = 32'(((PANEL_WIDTH >> j.scale) * 4) - 64);
      "format": w[0][14:12] = 3'd2;
      "format7": w[0][14:12] = 3'd7;
      default: ;
    endcase
    for (int k = 0; k < 16; k++) begin
      slr_tb_mem_pkg::write32(a + 4 * k, w[k]);
    end
  endtask

  function automatic exp_job_t random_job();
    exp_job_t j;
    j.eye = 1'($urandom);
    j.scale = $urandom % 4;
    j.fmt = $urandom % 2;
    j.dst = DST_BASE + 64 * longint'($urandom % 65536);
    j.pitch = ((PANEL_WIDTH >> j.scale) * 4) + 64 * ($urandom % 4);
    j.tag = $urandom % 65536;
    return j;
  endfunction

  // software submits n jobs on a ring
  task automatic submit(int c, int n);
    for (int k = 0; k < n; k++) begin
      exp_job_t j;
      while ((prod[c] - cons_model[c] + 65536) % 65536 >= (1 << ring[c].size_log2)) begin
        @(posedge clk);
      end
      j = random_job();
      write_desc(c, prod[c], j);
      expected[c].push_back(j);
      prod[c] = (prod[c] + 1) % 65536;
    end
  endtask

  // drive ring producer indices and doorbells
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      doorbell[c] <= (ring[c].prod != 16'(prod[c]));
      ring[c].prod <= 16'(prod[c]);
    end
  end

  // memory model for descriptor fetches, reordered across contexts
  always @(negedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= '0;
    end else begin
      rd_req_ready <= !mem_ready_random || ($urandom % 100) < 70;
      rd_rsp_valid <= 1'b0;
      if (rsp_index < 0) begin
        int cand[$];
        cand.delete();
        foreach (fetches[i]) begin
          if (fetches[i].due <= cycle && !rsp_hold[fetches[i].ctx]) cand.push_back(i);
        end
        if (cand.size() > 0 && ($urandom % 100) < 80) begin
          rsp_index = cand[$urandom % cand.size()];
          rsp_beat = 0;
        end
      end
      if (rsp_index >= 0) begin
        fetch_t f;
        f = fetches[rsp_index];
        rd_rsp_valid <= 1'b1;
        for (int k = 0; k < 8; k++) begin
          rd_rsp.data[32*k+:32] <= slr_tb_mem_pkg::read32(f.addr + 32 * rsp_beat + 4 * k);
        end
        rd_rsp.tag <= 8'(f.tag);
        rd_rsp.ctx <= 3'(f.ctx);
        rd_rsp.resp <= axi_resp_e'(slr_tb_mem_pkg::resp_of(f.addr));
        rd_rsp.last <= (rsp_beat == 1);
        if (rsp_beat == 1) begin
          fetches.delete(rsp_index);
          rsp_index = -1;
        end else begin
          rsp_beat = 1;
        end
      end
    end
  end

  // jobs complete after a random time, busy flags follow the model
  always @(negedge clk) begin
    job_done <= '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (job_running[c] && !job_done[c]) begin
        if (job_delay[c] > 0) begin
          job_delay[c]--;
        end else begin
          job_done[c] <= 1'b1;
          job_delay[c] = 5 + $urandom % 40;
        end
      end
      rd_busy[c] <= (fetch_count[c] != 0) || (hold_rd[c] > 0);
      sched_busy[c] <= job_running[c] || (hold_busy[c] > 0);
      wr_busy[c] <= hold_wr[c] > 0;
      tcache_busy[c] <= (hold_cache[c] > 0) || (tcache_hold[c] > 0);
      if (hold_busy[c] > 0) hold_busy[c]--;
      if (hold_rd[c] > 0) hold_rd[c]--;
      if (hold_wr[c] > 0) hold_wr[c]--;
      if (hold_cache[c] > 0) hold_cache[c]--;
      if (tcache_hold[c] > 0) tcache_hold[c]--;
    end
  end

  // monitor and checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (rd_req_valid || rd_rsp_ready) fail("handshake high in reset");
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        fetch_t f;
        int c;
        c = int'(rd_req.ctx);
        if (rd_req.len != 4'd1 || rd_req.rt) fail("fetch is not one two-beat best-effort read");
        if (rd_req.addr != entry_addr(c, cons_model[c])) begin
          fail($sformatf("ctx %0d fetch addr %h expected %h", c, rd_req.addr, entry_addr(c, cons_model[c])));
        end
        if (fetch_count[c] != 0) fail($sformatf("ctx %0d has two fetches out", c));
        if (job_running[c]) fail($sformatf("ctx %0d fetches while a job runs", c));
        if (ctx_halted[c]) fail($sformatf("halted ctx %0d fetches", c));
        f.ctx = c;
        f.addr = rd_req.addr;
        f.tag = int'(rd_req.tag);
        f.due = cycle + 3 + $urandom % 50;
        fetches.push_back(f);
        fetch_count[c]++;
      end
      if (rd_rsp_valid && rd_rsp.last) begin
        fetch_count[rd_rsp.ctx]--;
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        // a job starts
        if (job_running[c] && !job_seen[c]) begin
          job_seen[c] = 1'b1;
          if (expected[c].size() == 0) begin
            fail($sformatf("ctx %0d runs a job nobody submitted", c));
          end else begin
            exp_job_t e;
            e = expected[c][0];
            if (job[c].eye != e.eye || int'(job[c].scale) != e.scale || int'(job[c].fmt) != e.fmt
                || job[c].dst != e.dst || int'(job[c].pitch) != e.pitch || int'(job[c].tag) != e.tag) begin
              fail($sformatf("ctx %0d job tag %h dst %h pitch %0d, expected tag %h dst %h pitch %0d",
                             c, job[c].tag, job[c].dst, job[c].pitch, e.tag, e.dst, e.pitch));
            end
          end
        end
        if (job_running[c] != job[c].valid) fail("job_running differs from job valid");

        // a job completes
        if (job_done[c] && job_running[c]) begin
          void'(expected[c].pop_front());
          cons_model[c] = (cons_model[c] + 1) % 65536;
          jobs_done[c]++;
          job_seen[c] = 1'b0;
        end
        if (!job_running[c]) job_seen[c] = 1'b0;

        if (ctx_clear[c]) begin
          clears_seen[c]++;
          if (sched_busy[c] || rd_busy[c] || wr_busy[c] || tcache_busy[c]) begin
            fail($sformatf("ctx %0d cleared while busy", c));
          end
          if (!ctx_drain[c] || !reset_busy[c]) fail($sformatf("ctx %0d clear outside drain", c));
          tcache_hold[c] = 6;
        end
        if (reset_done_evt[c]) begin
          resets_done[c]++;
          if (tcache_busy[c]) fail($sformatf("ctx %0d reset done while the cache is busy", c));
        end
      end

      // consumer index and done event one cycle after the completion
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_done_evt[c] && ring_cons[c] != 16'(cons_model[c])) begin
          fail($sformatf("ctx %0d cons %0d expected %0d", c, ring_cons[c], cons_model[c]));
        end
      end

      if (desc_err_valid) begin
        desc_errs_seen++;
        if (desc_err_expected.size() == 0) begin
          fail($sformatf("descriptor error ctx %0d code %0d not expected", desc_err.ctx, desc_err.code));
        end else begin
          desc_err_t e;
          e = desc_err_expected.pop_front();
          if (desc_err != e) begin
            fail($sformatf("descriptor error ctx %0d code %0d, expected ctx %0d code %0d",
                           desc_err.ctx, desc_err.code, e.ctx, e.code));
          end
        end
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $finish;
      end
    end
  end

  // count done events and check them against completions
  int done_evts[NUM_CTX];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_done_evt[c]) done_evts[c]++;
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_jobs(int c, int target, int limit);
    int waited;
    waited = 0;
    while (jobs_done[c] < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (jobs_done[c] < target) fail($sformatf("ctx %0d finished %0d of %0d jobs", c, jobs_done[c], target));
  endtask

  // keep contexts 0 and 3 busy in the background
  task automatic feed();
    feed_active = 1'b1;
    while (feeding) begin
      submit(0, 1);
      if (rsp_hold[3] == 1'b0 && !ctx_drain[3] && !ctx_halted[3]) submit(3, 1);
      wait_cycles(3);
    end
    feed_active = 1'b0;
  endtask

  // context reset as software and the fault unit see it
  task automatic context_reset(int c, int hold);
    int clears;
    int waited;
    clears = clears_seen[c];
    @(negedge clk);
    ctx_reset_req[c] = 1'b1;
    // the other units drain in a random order
    if (hold > 0) begin
      hold_busy[c] = $urandom % (hold + 1);
      hold_rd[c] = $urandom % (hold + 1);
      hold_wr[c] = $urandom % (hold + 1);
      hold_cache[c] = $urandom % (hold + 1);
    end
    @(negedge clk);
    ctx_reset_req[c] = 1'b0;
    waited = 0;
    while (resets_done[c] == 0 && waited < 5000) begin
      @(posedge clk);
      if (!ctx_drain[c] && !reset_done_evt[c] && resets_done[c] == 0) fail($sformatf("ctx %0d drain dropped early", c));
      if (ctx_clear[c]) begin
        // the fault record, ring and job state clear together
        ctx_halted[c] = 1'b0;
        prod[c] = 0;
        cons_model[c] = 0;
        expected[c].delete();
      end
      waited++;
    end
    if (resets_done[c] == 0) fail($sformatf("ctx %0d reset did not finish", c));
    if (clears_seen[c] != clears + 1) fail($sformatf("ctx %0d cleared %0d times", c, clears_seen[c] - clears));
    resets_done[c] = 0;
    @(posedge clk);
    if (ctx_drain[c] || reset_busy[c]) fail($sformatf("ctx %0d still draining after done", c));
    if (ring_cons[c] != '0 || job_running[c]) fail($sformatf("ctx %0d ring or job not cleared", c));
  endtask

  // one bad descriptor, then the context reset that recovers from it
  task automatic bad_desc(int c, string bad, desc_err_e code);
    exp_job_t j;
    desc_err_t e;
    int seen;
    j = random_job();
    write_desc(c, prod[c], j, bad);
    prod[c] = (prod[c] + 1) % 65536;
    e.ctx = 3'(c);
    e.code = code;
    desc_err_expected.push_back(e);
    seen = desc_errs_seen;
    wait_cycles(150);
    if (desc_errs_seen != seen + 1) fail($sformatf("%s: %0d descriptor errors", bad, desc_errs_seen - seen));
    if (job_running[c]) fail($sformatf("%s: a bad descriptor started a job", bad));
    // the fault unit halts the context
    ctx_halted[c] = 1'b1;
    submit(c, 1);
    wait_cycles(80);
    if (job_running[c] || fetch_count[c] != 0) fail($sformatf("%s: halted ctx took a job", bad));
    context_reset(c, 10);
    $display("descriptor error %s: reported as code %0d, context recovered", bad, code);
  endtask

  initial begin
    int jobs_before[NUM_CTX];
    int clears_before;

    ctx_cfg = '0;
    ring = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].open = (c < 4);
      ctx_cfg[c].be_class = 1'b1;
      ring[c].base = ring_base(c);
      ring[c].size_log2 = 4'(2 + c % 3);
      prod[c] = 0;
      cons_model[c] = 0;
      job_delay[c] = 10;
    end
    ctx_reset_req = '0;
    ctx_halted = '0;
    slr_tb_mem_pkg::clear();
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;

    // jobs run in ring order, across ring wrap
    $display("phase 1: jobs in ring order on four contexts");
    for (int c = 0; c < 4; c++) submit(c, 3);
    wait_cycles(50);
    for (int c = 0; c < 4; c++) submit(c, 6);
    for (int c = 0; c < 4; c++) wait_jobs(c, 9, 20000);
    // more jobs than a ring of four holds, submitted as entries free up
    for (int n = 0; n < 6; n++) begin
      for (int c = 0; c < 4; c++) submit(c, 2);
      for (int c = 0; c < 4; c++) wait_jobs(c, 9 + 2 * (n + 1), 20000);
    end
    for (int c = 0; c < 4; c++) begin
      if (int'(ring_cons[c]) != 21) fail($sformatf("ctx %0d cons %0d after 21 jobs", c, ring_cons[c]));
    end
    $display("phase 1: %0d %0d %0d %0d jobs done", jobs_done[0], jobs_done[1], jobs_done[2], jobs_done[3]);
    wait_cycles(2);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (done_evts[c] != jobs_done[c]) fail($sformatf("ctx %0d %0d done events for %0d jobs", c, done_evts[c], jobs_done[c]));
    end
    if (jobs_done[4] != 0) fail("a closed context ran a job");

    // each descriptor error, on ctx 2, while ctx 0 keeps running
    $display("phase 2: descriptor errors");
    jobs_before[0] = jobs_done[0];
    feeding = 1'b1;
    fork
      feed();
    join_none
    bad_desc(2, "kind", DESC_ERR_KIND);
    bad_desc(2, "kind0", DESC_ERR_KIND);
    bad_desc(2, "res_w0b9", DESC_ERR_RESERVED);
    bad_desc(2, "res_w0b15", DESC_ERR_RESERVED);
    bad_desc(2, "res_w2", DESC_ERR_RESERVED);
    bad_desc(2, "res_w3", DESC_ERR_RESERVED);
    bad_desc(2, "res_w5", DESC_ERR_RESERVED);
    bad_desc(2, "res_w15", DESC_ERR_RESERVED);
    bad_desc(2, "align_dst", DESC_ERR_ALIGN);
    bad_desc(2, "align_pitch", DESC_ERR_ALIGN);
    bad_desc(2, "size", DESC_ERR_SIZE);
    bad_desc(2, "format", DESC_ERR_FORMAT);
    bad_desc(2, "format7", DESC_ERR_FORMAT);
    // a good descriptor runs after the last recovery
    jobs_before[2] = jobs_done[2];
    submit(2, 2);
    wait_jobs(2, jobs_before[2] + 2, 5000);
    feeding = 1'b0;
    wait_cycles(10);
    if (jobs_done[0] - jobs_before[0] < 20) fail("ctx 0 stalled during the descriptor errors");
    $display("phase 2: ctx 0 did %0d jobs meanwhile", jobs_done[0] - jobs_before[0]);
    wait_jobs(0, jobs_done[0] + expected[0].size(), 5000);
    wait_jobs(3, jobs_done[3] + expected[3].size(), 5000);

    // read error on the fetch: no descriptor error, the context stops
    $display("phase 3: read error on a descriptor fetch");
    slr_tb_mem_pkg::add_err_range(entry_addr(3, prod[3]), entry_addr(3, prod[3]) + 63, 2'b10);
    jobs_before[3] = jobs_done[3];
    submit(3, 1);
    wait_cycles(20);
    submit(3, 2);
    wait_cycles(200);
    if (jobs_done[3] != jobs_before[3]) fail("ctx 3 ran a job after a failed fetch");
    if (fetch_count[3] != 0) fail("ctx 3 fetched again after a failed fetch");
    begin
      int seen;
      seen = desc_errs_seen;
      ctx_halted[3] = 1'b1;
      wait_cycles(50);
      if (desc_errs_seen != seen) fail("read error gave a descriptor error");
    end
    slr_tb_mem_pkg::err_ranges.delete();
    context_reset(3, 5);

    // a halted context stops its running job and takes no new one
    $display("phase 4: halt with a job running");
    job_delay[1] = 400;
    submit(1, 3);
    while (!job_running[1]) @(posedge clk);
    jobs_before[1] = jobs_done[1];
    @(negedge clk);
    ctx_halted[1] = 1'b1;
    job_delay[1] = 400;
    wait_cycles(2);
    if (job_running[1]) fail("halted ctx 1 still runs its job");
    wait_cycles(300);
    if (jobs_done[1] != jobs_before[1] || job_running[1]) fail("halted ctx 1 advanced");
    if (int'(ring_cons[1]) != cons_model[1]) fail("halted ctx 1 moved its consumer index");
    context_reset(1, 20);
    job_delay[1] = 10;

    // reset with a fetch outstanding while ctx 0 and 3 keep running
    $display("phase 5: context reset with a read outstanding, others running");
    jobs_before[0] = jobs_done[0];
    jobs_before[3] = jobs_done[3];
    feeding = 1'b1;
    fork
      feed();
    join_none
    rsp_hold[1] = 1'b1;
    submit(1, 2);
    while (fetch_count[1] == 0) @(posedge clk);
    clears_before = clears_seen[1];
    fork
      context_reset(1, 30);
      begin
        wait_cycles(200);
        if (clears_seen[1] != clears_before) fail("ctx 1 cleared with its fetch outstanding");
        rsp_hold[1] = 1'b0;
      end
    join
    if (jobs_done[0] == jobs_before[0] || jobs_done[3] == jobs_before[3]) fail("other contexts stalled during the reset");
    $display("phase 5: ctx 0 did %0d and ctx 3 did %0d jobs during the reset", jobs_done[0] - jobs_before[0], jobs_done[3] - jobs_before[3]);
    // the ring restarts from index 0
    jobs_before[1] = jobs_done[1];
    submit(1, 3);
    wait_jobs(1, jobs_before[1] + 3, 5000);
    feeding = 1'b0;
    wait_cycles(10);
    wait_jobs(0, jobs_done[0] + expected[0].size(), 5000);
    wait_jobs(3, jobs_done[3] + expected[3].size(), 5000);

    // reset of an idle context
    $display("phase 6: reset of an idle context");
    context_reset(5, 0);

    // block reset in mid-traffic, then a doorbell in the first cycle after it
    $display("phase 7: block reset with jobs running, doorbell right after");
    feeding = 1'b1;
    fork
      feed();
    join_none
    wait_cycles(300);
    feeding = 1'b0;
    while (feed_active) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    for (int c = 0; c < NUM_CTX; c++) begin
      expected[c].delete();
      prod[c] = 0;
      cons_model[c] = 0;
      fetch_count[c] = 0;
      job_seen[c] = 1'b0;
      jobs_done[c] = 0;
      done_evts[c] = 0;
    end
    fetches.delete();
    rsp_index = -1;
    @(negedge clk);
    rst_n = 1'b1;
    submit(2, 1);
    wait_cycles(2);
    if (!rd_req_valid || rd_req.ctx != 3'd2) fail("no fetch right after the block reset");
    wait_jobs(2, 1, 2000);
    if (jobs_done[0] != 0 || jobs_done[3] != 0) fail("a job survived the block reset");
    $display("phase 7: first job after reset done");

    wait_cycles(20);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (done_evts[c] != jobs_done[c]) fail($sformatf("ctx %0d %0d done events for %0d jobs", c, done_evts[c], jobs_done[c]));
    end
    if (desc_err_expected.size() != 0) fail("descriptor errors missing");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
