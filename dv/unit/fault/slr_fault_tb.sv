// Fault unit testbench

module slr_fault_tb;

  import slr_pkg::*;

  localparam int MAX_CYCLES = 500000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  glb_cfg_t                  glb = '0;
  ctx_cfg_t    [NUM_CTX-1:0] ctx_cfg = '0;
  logic                      rd_err_valid = 1'b0;
  bus_err_t                  rd_err = '0;
  logic                      wr_err_valid = 1'b0;
  bus_err_t                  wr_err = '0;
  logic                      desc_err_valid = 1'b0;
  desc_err_t                 desc_err = '0;
  logic        [NUM_CTX-1:0] rd_busy = '0;
  logic        [NUM_CTX-1:0] rd_progress = '0;
  logic        [NUM_CTX-1:0] job_running = '0;
  logic        [NUM_CTX-1:0] job_progress = '0;
  logic        [NUM_CTX-1:0] ctx_clear = '0;
  logic        [NUM_CTX-1:0] ctx_halted;
  fault_info_t [NUM_CTX-1:0] fault_info;
  logic        [NUM_CTX-1:0] fault_evt;

  slr_fault u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_glb           (glb),
      .i_ctx_cfg       (ctx_cfg),
      .i_rd_err_valid  (rd_err_valid),
      .i_rd_err        (rd_err),
      .i_wr_err_valid  (wr_err_valid),
      .i_wr_err        (wr_err),
      .i_desc_err_valid(desc_err_valid),
      .i_desc_err      (desc_err),
      .i_rd_busy       (rd_busy),
      .i_rd_progress   (rd_progress),
      .i_job_running   (job_running),
      .i_job_progress  (job_progress),
      .i_ctx_clear     (ctx_clear),
      .o_ctx_halted    (ctx_halted),
      .o_fault_info    (fault_info),
      .o_fault_evt     (fault_evt)
  );

  // reference state
  bit          exp_halted      [NUM_CTX];
  fault_info_t exp_info        [NUM_CTX];
  bit          exp_evt         [NUM_CTX];
  longint      rd_stall        [NUM_CTX];
  longint      job_stall       [NUM_CTX];

  int          cycle_count = 0;
  int          errors = 0;
  int          checks = 0;
  int          faults_seen = 0;
  bit          random_mode = 0;
  int          err_pct = 2;

  always #1 clk = !clk;

  // cycle watchdog
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > MAX_CYCLES) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", cycle_count);
      $finish;
    end
  end

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", cycle_count, msg);
    end
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NUM_CTX; c++) begin
      exp_halted[c] = 0;
      exp_info[c] = '0;
      exp_evt[c] = 0;
      rd_stall[c] = 0;
      job_stall[c] = 0;
    end
  endfunction

  function automatic bit is_error(axi_resp_e resp);
    return resp == AXI_RESP_SLVERR || resp == AXI_RESP_DECERR;
  endfunction

  // One edge of the reference: a watchdog expires once its context has
  // been busy without progress for C_WATCHDOG x CYCLES_PER_US cycles.
  function automatic void model_step();
    longint limit;
    for (int c = 0; c < NUM_CTX; c++) begin
      bit          rd_hit;
      bit          wr_hit;
      bit          desc_hit;
      bit          rd_wd;
      bit          job_wd;
      fault_info_t info;
      limit = longint'(ctx_cfg[c].watchdog_us)
              * ((glb.cycles_per_us == '0) ? 64'd1 : longint'(glb.cycles_per_us));
      rd_hit = rd_err_valid && rd_err.ctx == c && is_error(rd_err.resp);
      wr_hit = wr_err_valid && wr_err.ctx == c && is_error(wr_err.resp);
      desc_hit = desc_err_valid && desc_err.ctx == c && desc_err.code >= DESC_ERR_KIND &&
          desc_err.code <= DESC_ERR_FORMAT;
      rd_wd = ctx_cfg[c].watchdog_us != 0 && rd_stall[c] >= limit;
      job_wd = ctx_cfg[c].watchdog_us != 0 && job_stall[c] >= limit;
      info = '0;
      if (rd_hit) begin
        info.code = (rd_err.resp == AXI_RESP_SLVERR) ? FAULT_RD_SLVERR : FAULT_RD_DECERR;
        info.addr = rd_err.addr;
      end else if (wr_hit) begin
        info.code = (wr_err.resp == AXI_RESP_SLVERR) ? FAULT_WR_SLVERR : FAULT_WR_DECERR;
        info.addr = wr_err.addr;
      end else if (desc_hit) begin
        info.code = FAULT_DESC;
        info.desc = desc_err.code;
      end else if (rd_wd) begin
        info.code = FAULT_WD_READ;
      end else if (job_wd) begin
        info.code = FAULT_WD_JOB;
      end
      exp_evt[c] = 0;
      if (ctx_clear[c]) begin
        exp_halted[c] = 0;
        exp_info[c]   = '0;
      end else if (!exp_halted[c] && info.code != FAULT_NONE) begin
        exp_halted[c] = 1;
        exp_info[c] = info;
        exp_evt[c] = 1;
      end
      if (ctx_clear[c] || exp_halted[c] || ctx_cfg[c].watchdog_us == 0) begin
        rd_stall[c]  = 0;
        job_stall[c] = 0;
      end else begin
        rd_stall[c]  = (rd_busy[c] && !rd_progress[c]) ? rd_stall[c] + 1 : 0;
        job_stall[c] = (job_running[c] && !job_progress[c]) ? job_stall[c] + 1 : 0;
      end
    end
  endfunction

  // compare and step at every edge
  always @(posedge clk) begin : monitor
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        check(ctx_halted[c] == exp_halted[c], $sformatf(
              "o_ctx_halted[%0d] %b expected %b", c, ctx_halted[c], exp_halted[c]));
        check(fault_info[c] == exp_info[c], $sformatf(
              "o_fault_info[%0d] %h expected %h", c, fault_info[c], exp_info[c]));
        check(fault_evt[c] == exp_evt[c], $sformatf(
              "o_fault_evt[%0d] %b expected %b", c, fault_evt[c], exp_evt[c]));
        if (fault_evt[c]) faults_seen++;
      end
      model_step();
    end
  end

  // random traffic of errors, busy and progress
  always @(negedge clk) begin
    if (random_mode) begin
      rd_err_valid = $urandom_range(99) < err_pct;
      rd_err = '{ctx: 3'($urandom), resp: axi_resp_e'($urandom), addr: {$urandom, $urandom}};
      wr_err_valid = $urandom_range(99) < err_pct;
      wr_err = '{ctx: 3'($urandom), resp: axi_resp_e'($urandom), addr: {$urandom, $urandom}};
      desc_err_valid = $urandom_range(99) < err_pct;
      desc_err = '{ctx: 3'($urandom), code: desc_err_e'($urandom_range(7))};
      for (int c = 0; c < NUM_CTX; c++) begin
        if ($urandom_range(63) == 0) rd_busy[c] = !rd_busy[c];
        if ($urandom_range(63) == 0) job_running[c] = !job_running[c];
        rd_progress[c] = $urandom_range(99) < 2;
        job_progress[c] = $urandom_range(99) < 2;
        ctx_clear[c] = ctx_halted[c] && $urandom_range(99) < 5;
      end
    end
  end

  task automatic quiet();
    rd_err_valid = 1'b0;
    wr_err_valid = 1'b0;
    desc_err_valid = 1'b0;
    rd_busy = '0;
    rd_progress = '0;
    job_running = '0;
    job_progress = '0;
    ctx_clear = '0;
  endtask

  task automatic clear_all();
    ctx_clear = '1;
    @(negedge clk);
    ctx_clear = '0;
  endtask

  task automatic inject(input bit rd, input bit wr, input bit desc, input int ctx,
                        input axi_resp_e resp, input logic [39:0] addr, input desc_err_e code);
    rd_err_valid = rd;
    rd_err = '{ctx: 3'(ctx), resp: resp, addr: addr};
    wr_err_valid = wr;
    wr_err = '{ctx: 3'(ctx), resp: resp, addr: ~addr};
    desc_err_valid = desc;
    desc_err = '{ctx: 3'(ctx), code: code};
    @(negedge clk);
    rd_err_valid   = 1'b0;
    wr_err_valid   = 1'b0;
    desc_err_valid = 1'b0;
  endtask

  // Hold busy from now and return the cycles until the halt shows, which the
  // registered output makes one more than the watchdog length.
  task automatic time_watchdog(input int ctx, input bit job, output int cycles);
    int start = cycle_count;
    if (job) job_running[ctx] = 1'b1;
    else rd_busy[ctx] = 1'b1;
    while (!ctx_halted[ctx] && cycle_count - start < 100000) @(negedge clk);
    cycles = cycle_count - start;
    rd_busy[ctx] = 1'b0;
    job_running[ctx] = 1'b0;
  endtask

  task automatic test_priority();
    $display("fault: read, write and descriptor errors in one cycle");
    inject(1, 1, 1, 2, AXI_RESP_SLVERR, 40'h12_3456_7800, DESC_ERR_SIZE);
    check(ctx_halted == 8'h04, "context 2 halted alone");
    check(fault_info[2].code == FAULT_RD_SLVERR && fault_info[2].addr == 40'h12_3456_7800,
          "read fault kept over write and descriptor");
    clear_all();
    inject(0, 1, 1, 2, AXI_RESP_DECERR, 40'h00_0000_1040, DESC_ERR_KIND);
    check(fault_info[2].code == FAULT_WR_DECERR && fault_info[2].addr == ~40'h00_0000_1040,
          "write fault kept over descriptor");
    clear_all();
    inject(0, 0, 1, 2, AXI_RESP_OKAY, 40'h0, DESC_ERR_ALIGN);
    check(fault_info[2].code == FAULT_DESC && fault_info[2].desc == DESC_ERR_ALIGN,
          "descriptor fault and detail");

    $display("fault: later faults do not replace the first");
    inject(1, 0, 0, 2, AXI_RESP_DECERR, 40'h55_0000_0000, DESC_ERR_NONE);
    check(fault_info[2].code == FAULT_DESC, "first fault kept");
    repeat (20) @(negedge clk);
    check(ctx_halted[2], "halt held");
    clear_all();
    check(!ctx_halted[2] && fault_info[2] == '0, "clear drops the halt and the record");

    $display("fault: responses that are not errors");
    inject(1, 1, 0, 4, AXI_RESP_OKAY, 40'h1, DESC_ERR_NONE);
    inject(1, 1, 0, 4, AXI_RESP_EXOKAY, 40'h1, DESC_ERR_NONE);
    inject(0, 0, 1, 4, AXI_RESP_OKAY, 40'h1, DESC_ERR_NONE);
    inject(0, 0, 1, 4, AXI_RESP_OKAY, 40'h1, DESC_ERR_READ);
    check(ctx_halted == '0, "no fault from OKAY, EXOKAY or a descriptor read failure");

    $display("fault: clear and fault in one cycle");
    inject(1, 0, 0, 5, AXI_RESP_SLVERR, 40'h2, DESC_ERR_NONE);
    ctx_clear[5] = 1'b1;
    inject(1, 0, 0, 5, AXI_RESP_DECERR, 40'h3, DESC_ERR_NONE);
    ctx_clear[5] = 1'b0;
    check(!ctx_halted[5], "clear wins over a fault in its cycle");
    inject(0, 1, 0, 5, AXI_RESP_SLVERR, 40'h4, DESC_ERR_NONE);
    check(ctx_halted[5] && fault_info[5].code == FAULT_WR_SLVERR, "new fault after the clear");
    clear_all();

    $display("fault: faults of three contexts in one cycle");
    rd_err_valid = 1'b1;
    rd_err = '{ctx: 3'd1, resp: AXI_RESP_DECERR, addr: 40'h01_0000_0040};
    wr_err_valid = 1'b1;
    wr_err = '{ctx: 3'd2, resp: AXI_RESP_SLVERR, addr: 40'h02_0000_0080};
    desc_err_valid = 1'b1;
    desc_err = '{ctx: 3'd3, code: DESC_ERR_FORMAT};
    @(negedge clk);
    rd_err_valid   = 1'b0;
    wr_err_valid   = 1'b0;
    desc_err_valid = 1'b0;
    check(ctx_halted == 8'h0E && fault_evt == 8'h0E, "three contexts halt together");
    check(fault_info[1].code == FAULT_RD_DECERR && fault_info[1].addr == 40'h01_0000_0040,
          "context 1 keeps its read fault");
    check(fault_info[2].code == FAULT_WR_SLVERR && fault_info[2].addr == 40'h02_0000_0080,
          "context 2 keeps its write fault");
    check(fault_info[3].code == FAULT_DESC && fault_info[3].desc == DESC_ERR_FORMAT,
          "context 3 keeps its descriptor fault");
    @(negedge clk);
    check(fault_evt == '0, "fault events are one cycle");
    ctx_clear = 8'h04;
    @(negedge clk);
    ctx_clear = '0;
    check(ctx_halted == 8'h0A, "clearing context 2 leaves 1 and 3 halted");
    clear_all();

    $display("fault: descriptor error in the cycle a watchdog expires");
    glb.cycles_per_us = 12'd5;
    ctx_cfg[6].watchdog_us = 16'd2;
    rd_busy[6] = 1'b1;
    job_running[6] = 1'b1;
    repeat (10) @(negedge clk);
    inject(0, 0, 1, 6, AXI_RESP_OKAY, 40'h0, DESC_ERR_RESERVED);
    check(fault_info[6].code == FAULT_DESC, "descriptor over watchdog");
    rd_busy[6] = 1'b0;
    job_running[6] = 1'b0;
    clear_all();
    rd_busy[6] = 1'b1;
    job_running[6] = 1'b1;
    repeat (12) @(negedge clk);
    check(fault_info[6].code == FAULT_WD_READ, "read watchdog over job watchdog");
    rd_busy[6] = 1'b0;
    job_running[6] = 1'b0;
    clear_all();
  endtask

  task automatic test_watchdog();
    int cycles;
    int wd_values[] = '{1, 2, 3};
    $display("fault: watchdog at 450 cycles per microsecond");
    glb.cycles_per_us = 12'd450;
    foreach (wd_values[i]) begin
      for (int job = 0; job < 2; job++) begin
        ctx_cfg[3].watchdog_us = 16'(wd_values[i]);
        time_watchdog(3, job[0], cycles);
        check(cycles == wd_values[i] * 450 + 1, $sformatf(
              "%s watchdog of %0d us halted after %0d cycles",
              job ? "job" : "read",
              wd_values[i],
              cycles
              ));
        check(fault_info[3].code == (job ? FAULT_WD_JOB : FAULT_WD_READ), "watchdog code");
        $display("fault: %s watchdog of %0d us took %0d cycles", job ? "job" : "read",
                 wd_values[i], cycles);
        clear_all();
      end
    end

    // The microsecond count must hold at its top value, so that the longest setting still
    // expires rather than wrapping to zero.
    $display("fault: longest watchdog at one cycle per microsecond, and zero counted as one");
    for (int setting = 0; setting < 2; setting++) begin
      glb.cycles_per_us = 12'(setting);
      for (int job = 0; job < 2; job++) begin
        ctx_cfg[3].watchdog_us = 16'hffff;
        time_watchdog(3, job[0], cycles);
        check(cycles == 65535 + 1, $sformatf(
              "%s watchdog of 65535 us at CYCLES_PER_US %0d halted after %0d cycles",
              job ? "job" : "read",
              setting,
              cycles
              ));
        check(fault_info[3].code == (job ? FAULT_WD_JOB : FAULT_WD_READ), "watchdog code");
        $display("fault: %s watchdog of 65535 us at CYCLES_PER_US %0d took %0d cycles",
                 job ? "job" : "read", setting, cycles);
        clear_all();
      end
    end

    $display("fault: progress restarts the watchdog");
    glb.cycles_per_us = 12'd10;
    ctx_cfg[1].watchdog_us = 16'd3;
    rd_busy[1] = 1'b1;
    repeat (10) begin
      repeat (29) @(negedge clk);
      rd_progress[1] = 1'b1;
      @(negedge clk);
      rd_progress[1] = 1'b0;
    end
    check(!ctx_halted[1], "no timeout with progress every 30 cycles");
    repeat (31) @(negedge clk);
    check(ctx_halted[1] && fault_info[1].code == FAULT_WD_READ, "timeout after 30 idle cycles");
    rd_busy[1] = 1'b0;
    clear_all();

    $display("fault: idle gaps restart the watchdog");
    job_running[1] = 1'b1;
    repeat (10) begin
      repeat (28) @(negedge clk);
      job_running[1] = 1'b0;
      @(negedge clk);
      job_running[1] = 1'b1;
    end
    check(!ctx_halted[1], "no timeout across idle gaps");
    job_running[1] = 1'b0;

    $display("fault: zero disables the watchdog");
    ctx_cfg[1].watchdog_us = 16'd0;
    rd_busy[1] = 1'b1;
    job_running[1] = 1'b1;
    repeat (2000) @(negedge clk);
    check(!ctx_halted[1], "no timeout with C_WATCHDOG zero");
    quiet();
    @(negedge clk);
  endtask

  task automatic test_random();
    $display("fault: random errors, busy and progress on every context");
    glb.cycles_per_us = 12'd7;
    for (int c = 0; c < NUM_CTX; c++) ctx_cfg[c].watchdog_us = 16'(c % 4 + 1);
    random_mode = 1;
    repeat (40000) @(negedge clk);
    random_mode = 0;
    quiet();
    @(negedge clk);
    clear_all();

    $display("fault: reset in mid-traffic");
    random_mode = 1;
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2000) @(negedge clk);
    random_mode = 0;
    quiet();
    @(negedge clk);
  endtask

  initial begin
    $display("fault testbench");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    glb.cycles_per_us = 12'd450;
    test_priority();
    test_watchdog();
    test_random();
    repeat (4) @(negedge clk);
    $display("%0d faults captured, %0d checks, %0d errors", faults_seen, checks, errors);
    if (errors == 0 && faults_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
