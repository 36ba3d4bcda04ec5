// Register block testbench

module slr_csr_tb;

  import slr_pkg::*;
  import slr_csr_model_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam bit [2:0] PRIV_SEC = 3'b001;
  localparam bit [2:0] PRIV_NS = 3'b011;
  localparam bit [2:0] USER_SEC = 3'b000;
  localparam bit [2:0] USER_NS = 3'b010;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   psel = 1'b0;
  logic                                   penable = 1'b0;
  logic                                   pwrite = 1'b0;
  logic        [              15:0]       paddr = '0;
  logic        [              31:0]       pwdata = '0;
  logic        [               3:0]       pstrb = '0;
  logic        [               2:0]       pprot = '0;
  logic        [              31:0]       prdata;
  logic                                   pready;
  logic                                   pslverr;
  glb_cfg_t                               glb;
  ctx_cfg_t    [       NUM_CTX-1:0]       ctx_cfg;
  ring_cfg_t   [       NUM_CTX-1:0]       ring;
  logic        [       NUM_CTX-1:0]       doorbell;
  bind_set_t                              bind_out;
  logic        [      NUM_EYES-1:0]       bind_bank;
  logic        [      NUM_EYES-1:0]       bind_pending;
  logic        [      NUM_EYES-1:0]       bind_flip = '0;
  pose_set_t                              pose_out;
  logic        [      NUM_EYES-1:0]       pose_bank;
  logic        [      NUM_EYES-1:0]       pose_pending;
  logic        [      NUM_EYES-1:0]       pose_flip = '0;
  logic        [      NUM_EYES-1:0]       capture = '0;
  logic        [      NUM_EYES-1:0][CAPTURE_W-1:0] capture_bank = '0;
  logic        [      NUM_EYES-1:0][NUM_CAPTURE-1:0] capture_busy = '0;
  logic                                   sweep_valid;
  logic        [               7:0]       sweep_key;
  logic                                   sweep_ready = 1'b0;
  logic                                   sweep_done = 1'b0;
  owner_t      [NUM_SLOTS_BIND-1:0]       slot_owner;
  logic        [       NUM_CTX-1:0]       ctx_reset_req;
  logic        [       NUM_CTX-1:0]       ctx_clear = '0;
  logic        [       NUM_CTX-1:0]       ctx_halted = '0;
  fault_info_t [       NUM_CTX-1:0]       fault_info = '0;
  logic        [       NUM_CTX-1:0]       fault_evt = '0;
  logic        [       NUM_CTX-1:0][15:0] ring_cons = '0;
  logic        [       NUM_CTX-1:0]       job_running = '0;
  logic        [       NUM_CTX-1:0]       reset_busy = '0;
  logic        [       NUM_CTX-1:0]       job_done_evt = '0;
  logic        [       NUM_CTX-1:0]       reset_done_evt = '0;
  logic        [      NUM_EYES-1:0]       underrun_evt = '0;
  logic        [      NUM_EYES-1:0]       frame_done_evt = '0;
  logic                                   idle = 1'b1;
  logic        [       NUM_CTX-1:0]       ctx_irq;
  logic                                   irq;

  slr_csr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_glb           (glb),
      .o_ctx_cfg       (ctx_cfg),
      .o_ring          (ring),
      .o_doorbell      (doorbell),
      .o_bind          (bind_out),
      .o_bind_bank     (bind_bank),
      .o_bind_pending  (bind_pending),
      .i_bind_flip     (bind_flip),
      .o_pose          (pose_out),
      .o_pose_bank     (pose_bank),
      .o_pose_pending  (pose_pending),
      .i_pose_flip     (pose_flip),
      .i_capture       (capture),
      .i_capture_bank  (capture_bank),
      .i_capture_busy  (capture_busy),
      .o_sweep_valid   (sweep_valid),
      .o_sweep_key     (sweep_key),
      .i_sweep_ready   (sweep_ready),
      .i_sweep_done    (sweep_done),
      .o_slot_owner    (slot_owner),
      .o_ctx_reset_req (ctx_reset_req),
      .i_ctx_clear     (ctx_clear),
      .i_ctx_halted    (ctx_halted),
      .i_fault_info    (fault_info),
      .i_fault_evt     (fault_evt),
      .i_ring_cons     (ring_cons),
      .i_job_running   (job_running),
      .i_reset_busy    (reset_busy),
      .i_job_done_evt  (job_done_evt),
      .i_reset_done_evt(reset_done_evt),
      .i_underrun_evt  (underrun_evt),
      .i_frame_done_evt(frame_done_evt),
      .i_idle          (idle),
      .o_ctx_irq       (ctx_irq),
      .o_irq           (irq)
  );

  csr_model m = new();
  string    test_name;
  int       cycle_count = 0;
  int       errors = 0;
  int       checks = 0;
  int       accesses = 0;
  int       failed_accesses = 0;
  bit       random_events = 0;
  bit       random_flips = 0;
  bit       random_hw = 0;
  int       event_pct = 3;
  int       flip_pct = 20;

  always #1 clk = !clk;

  // sweep stub: takes a request after a random wait and answers after a random latency
  int       sweep_latency_max = 6;
  bit       sweep_hold = 0;
  bit       stub_busy = 0;
  bit [7:0] stub_key;
  int       stub_wait;
  bit       stub_same_cycle;
  int       sweeps_taken = 0;
  int       sweeps_answered = 0;
  bit       key_dirty [256];
  bit       key_used_in_sweep [256];
  bit       key_sweeping [256];

  always @(negedge clk) begin
    sweep_done = 1'b0;
    sweep_ready = 1'b0;
    stub_same_cycle = 1'b0;
    if (rst_n) begin
      if (stub_busy && !sweep_hold) begin
        if (stub_wait == 0) sweep_done = 1'b1;
        else stub_wait--;
      end
      if (sweep_valid && !stub_busy && $urandom_range(3) != 0) begin
        sweep_ready = 1'b1;
        if ($urandom_range(7) == 0 && !sweep_hold) begin
          sweep_done = 1'b1;
          stub_same_cycle = 1'b1;
        end
      end
    end
  end
  // cycle watchdog
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > MAX_CYCLES) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", cycle_count);
      $finish;
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle_count, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // compare every output with the model
  function automatic void check_outputs();
    glb_cfg_t eg = m.exp_glb();
    check(glb == eg, $sformatf("o_glb %h expected %h", glb, eg));
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      check(slot_owner[s] == m.exp_owner(s), $sformatf("o_slot_owner[%0d]", s));
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_cfg_t  ec = m.exp_ctx(x);
      ring_cfg_t er = m.exp_ring(x);
      check(ctx_cfg[x] == ec, $sformatf("o_ctx_cfg[%0d] %h expected %h", x, ctx_cfg[x], ec));
      check(ring[x] == er, $sformatf("o_ring[%0d] %h expected %h", x, ring[x], er));
      check(ctx_irq[x] == m.exp_ctx_irq(x), $sformatf("o_ctx_irq[%0d]", x));
    end
    check(doorbell == m.doorbell, $sformatf("o_doorbell %b expected %b", doorbell, m.doorbell));
    check(ctx_reset_req == m.reset_req, $sformatf(
          "o_ctx_reset_req %b expected %b", ctx_reset_req, m.reset_req));
    check(irq == m.exp_irq(), "o_irq");
    for (int e = 0; e < NUM_EYES; e++) begin
      check(pose_bank[e] == m.pose_sel[e], $sformatf("o_pose_bank[%0d]", e));
      check(pose_pending[e] == m.pose_pending[e], $sformatf("o_pose_pending[%0d]", e));
      check(bind_bank[e] == m.bind_sel[e], $sformatf("o_bind_bank[%0d]", e));
      check(bind_pending[e] == m.bind_pending[e], $sformatf("o_bind_pending[%0d]", e));
      for (int k = 0; k < SET_BANKS; k++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          pose_t ep = m.exp_pose(e, k, l);
          bind_t eb = m.exp_bind(e, k, l);
          check(pose_out[e][k][l] == ep, $sformatf(
                "o_pose[%0d][%0d][%0d] %h expected %h", e, k, l, pose_out[e][k][l], ep));
          check(bind_out[e][k][l] == eb, $sformatf(
                "o_bind[%0d][%0d][%0d] %h expected %h", e, k, l, bind_out[e][k][l], eb));
        end
      end
    end
  endfunction

  // sample inputs, check outputs and step the model at every edge
  always @(posedge clk) begin : monitor
    apb_access_t        a;
    hw_events_t         ev;
    bit                 exp_err;
    bit          [31:0] exp_data;
    m.hw.idle = idle;
    m.hw.halted = ctx_halted;
    m.hw.job_running = job_running;
    m.hw.reset_busy = reset_busy;
    for (int x = 0; x < NUM_CTX; x++) begin
      m.hw.fault_code[x] = fault_info[x].code;
      m.hw.fault_desc[x] = fault_info[x].desc;
      m.hw.fault_addr[x] = fault_info[x].addr;
      m.hw.ring_cons[x]  = ring_cons[x];
    end
    ev.fault_evt = fault_evt;
    ev.job_done = job_done_evt;
    ev.reset_done = reset_done_evt;
    ev.ctx_clear = ctx_clear;
    ev.underrun = underrun_evt;
    ev.frame_done = frame_done_evt;
    ev.pose_flip = pose_flip;
    ev.bind_flip = bind_flip;
    ev.capture = capture;
    for (int e = 0; e < NUM_EYES; e++) ev.capture_bank[e] = capture_bank[e];
    for (int e = 0; e < NUM_EYES; e++) ev.capture_busy[e] = capture_busy[e];
    ev.sweep_done = rst_n && sweep_done;
    ev.sweep_done_key = stub_same_cycle ? sweep_key : stub_key;
    a.valid = psel && penable;
    a.write = pwrite;
    a.addr = paddr;
    a.wdata = pwdata;
    a.strb = pstrb;
    a.prot = pprot;
    if (!rst_n) begin
      key_dirty = '{default: 0};
      key_sweeping = '{default: 0};
      stub_busy = 0;
      check(!pready, "o_pready high in reset");
      m.reset();
    end else begin
      check_outputs();
      if (a.valid) begin
        exp_err  = m.fails(a);
        exp_data = (!a.write && !exp_err) ? m.read(a.addr) : 32'd0;
        accesses++;
        if (exp_err) failed_accesses++;
        check(pready, "o_pready low in an access phase");
        check(pslverr == exp_err, $sformatf(
              "%s %h prot %b: o_pslverr %b expected %b",
              a.write ? "write" : "read",
              a.addr,
              a.prot,
              pslverr,
              exp_err
              ));
        check(prdata == exp_data, $sformatf(
              "read %h: o_prdata %h expected %h", a.addr, prdata, exp_data));
      end
      sweep_checks();
      m.cycle(a, ev);
    end
  end

  // Check every sweep request against the key rules and every commit against
  // the history of its key: a key that carried lines must have been swept
  // after its last use before it becomes active again.
  function automatic void sweep_checks();
    bit [1:0][1:0] busy;
    for (int e = 0; e < NUM_EYES; e++) busy[e] = capture_busy[e];
    for (int e = 0; e < NUM_EYES; e++) begin
      for (int k = 0; k < SET_BANKS; k++) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (bind_out[e][k][l].enable && (k < 2 || capture_busy[e][k-2])) begin
            key_dirty[bind_out[e][k][l].surface] = 1;
            key_used_in_sweep[bind_out[e][k][l].surface] = 1;
          end
        end
      end
    end
    if (sweep_valid && sweep_ready) begin
      int s = sweep_key[7:5];
      // the key was chosen a cycle or more before the handshake, when the
      // captures in use may have left another count next
      check((sweep_key == m.surface[s] && !m.cur_clean[s]) || m.unclean_ahead(sweep_key),
            $sformatf("sweep of key %h that needs none", sweep_key));
      check(!m.held(sweep_key, busy), $sformatf("sweep of key %h while a binding holds it",
                                                 sweep_key));
      sweeps_taken++;
      key_sweeping[sweep_key] = 1;
      key_used_in_sweep[sweep_key] = 0;
      stub_key = sweep_key;
      stub_busy = !stub_same_cycle;
      stub_wait = $urandom_range(sweep_latency_max);
    end
    if (sweep_done) begin
      bit [7:0] key = stub_same_cycle ? sweep_key : stub_key;
      check(key_sweeping[key], $sformatf("sweep answer for key %h without a request", key));
      if (!key_used_in_sweep[key]) key_dirty[key] = 0;
      key_sweeping[key] = 0;
      stub_busy = 0;
      sweeps_answered++;
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      if (bind_flip[e]) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          int s = NUM_LAYERS * e + l;
          bit active = 0;
          for (int k = 0; k < 2; k++) begin
            active |= bind_out[e][k][l].enable && bind_out[e][k][l].surface == m.surface[s];
          end
          if (m.slot_pending[s] && !active) begin
            check(!key_dirty[m.surface[s]], $sformatf(
                  "slot %0d commits key %h, which still has lines of an earlier binding", s,
                  m.surface[s]));
          end
        end
      end
    end
  endfunction

  // random events, flips and status inputs
  always @(negedge clk) begin
    if (random_events) begin
      underrun_evt = '0;
      frame_done_evt = '0;
      job_done_evt = '0;
      fault_evt = '0;
      reset_done_evt = '0;
      ctx_clear = '0;
      for (int e = 0; e < NUM_EYES; e++) begin
        underrun_evt[e]   = ($urandom_range(99) < event_pct);
        frame_done_evt[e] = ($urandom_range(99) < event_pct);
      end
      for (int x = 0; x < NUM_CTX; x++) begin
        job_done_evt[x] = ($urandom_range(99) < event_pct);
        fault_evt[x] = ($urandom_range(99) < event_pct);
        reset_done_evt[x] = ($urandom_range(99) < event_pct);
        ctx_clear[x] = ($urandom_range(199) < event_pct);
      end
    end
    if (random_flips) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        pose_flip[e] = pose_pending[e] && ($urandom_range(99) < flip_pct);
        bind_flip[e] = bind_pending[e] && ($urandom_range(99) < flip_pct);
        capture[e] = ($urandom_range(99) < flip_pct / 2);
        capture_bank[e] = CAPTURE_W'($urandom);
      end
    end
    if (random_hw && $urandom_range(15) == 0) begin
      idle = $urandom_range(1);
      ctx_halted = $urandom;
      job_running = $urandom;
      reset_busy = $urandom;
      for (int x = 0; x < NUM_CTX; x++) begin
        fault_info[x] = '{
            code: fault_code_e'($urandom_range(7)),
            desc: desc_err_e'($urandom_range(5)),
            addr: {$urandom, $urandom}
        };
        ring_cons[x] = $urandom;
      end
    end
  end

  // APB master: call at a negedge, returns at the negedge after the access
  task automatic apb(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb, input bit [2:0] prot, output bit [31:0] rdata,
                     output bit err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'd0;
    pstrb = write ? strb : 4'd0;
    pprot = prot;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data, output bit err,
                    input bit [2:0] prot = PRIV_SEC, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    apb(1'b1, addr, data, strb, prot, unused, err);
  endtask

  task automatic rd(input bit [15:0] addr, output bit [31:0] data, output bit err,
                    input bit [2:0] prot = PRIV_SEC);
    apb(1'b0, addr, 32'd0, 4'h0, prot, data, err);
  endtask

  // write and state the outcome the specification gives
  task automatic wr_expect(input bit [15:0] addr, input bit [31:0] data, input bit exp_err,
                           input bit [2:0] prot = PRIV_SEC, input bit [3:0] strb = 4'hF);
    bit err;
    wr(addr, data, err, prot, strb);
    check(err == exp_err, $sformatf(
          "write %h = %h prot %b: error %b, expected %b", addr, data, prot, err, exp_err));
  endtask

  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] exp_data, input bit exp_err,
                           input bit [2:0] prot = PRIV_SEC);
    bit [31:0] data;
    bit err;
    rd(addr, data, err, prot);
    check(err == exp_err, $sformatf(
          "read %h prot %b: error %b, expected %b", addr, prot, err, exp_err));
    check(data == (exp_err ? 32'd0 : exp_data), $sformatf(
          "read %h: %h, expected %h", addr, data, exp_err ? 32'd0 : exp_data));
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit [15:0] ctx_addr(int x, int offset);
    return 16'(('h1000 * (x + 1)) + offset);
  endfunction

  function automatic bit [15:0] bind_addr(int x, int slot, int word_offset);
    return ctx_addr(x, 'h100 + 'h40 * slot + word_offset);
  endfunction

  // pick a register of a table at random
  function automatic reg_desc_t pick(ref reg_desc_t t[$]);
    return t[$urandom_range(t.size()-1)];
  endfunction

  // one random access, mode 0 anywhere, mode 1 poses, bindings and commits
  task automatic random_access(input int mode);
    bit [15:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    bit [ 2:0] prot;
    bit        write;
    bit        err;
    int        r = $urandom_range(99);
    int        x = $urandom_range(NUM_CTX - 1);
    int        s = $urandom_range(NUM_SLOTS_BIND - 1);
    if (mode == 0) begin
      if (r < 35) addr = 16'(pick(m.gt).offset);
      else if (r < 70) addr = ctx_addr(x, pick(m.ct).offset);
      else if (r < 90) addr = bind_addr(x, s, pick(m.bt).offset);
      else addr = 16'($urandom);
    end else begin
      if (r < 40) addr = 16'('h100 + 'h40 * s + 4 * $urandom_range(10));
      else if (r < 80) begin
        if ($urandom_range(9) != 0) x = s;
        addr = bind_addr(x, s, pick(m.bt).offset);
      end else if (r < 88) addr = 16'('h038);
      else if (r < 92) addr = 16'('h048);
      else addr = ctx_addr(x, 'h054);
    end
    write = $urandom_range(1);
    data  = $urandom;

    // hand one slot to another owner, or keep it
    if (addr == 16'h048) begin
      data = m.g['h048];
      if ($urandom_range(3) != 0) data[4*s+:4] = 4'($urandom);
    end
    strb  = ($urandom_range(9) < 7) ? 4'hF : 4'($urandom);
    prot  = ($urandom_range(9) < 7) ? PRIV_SEC : 3'($urandom);
    if (write) wr(addr, data, err, prot, strb);
    else rd(addr, data, err, prot);
  endtask

  // write a register and read it back through the model's mask
  task automatic rw_check(input bit [15:0] addr, input bit [31:0] data, input bit [31:0] mask,
                          input bit [3:0] strb = 4'hF);
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] lane;
    bit        err;
    bit        write_err;
    rd(addr, old_value, err);
    wr(addr, data, write_err, PRIV_SEC, strb);
    lane = lanes(strb);
    rd(addr, new_value, err);
    check(new_value == (write_err ? old_value : (((old_value & ~lane) | (data & lane)) & mask)),
          $sformatf(
          "read back %h: %h after writing %h strobes %b over %h",
          addr,
          new_value,
          data,
          strb,
          old_value
          ));
  endtask

  function automatic bit [31:0] owners_one_to_one();
    bit [31:0] value = 0;
    for (int s = 0; s < NUM_SLOTS_BIND; s++) value[4*s+:4] = 4'(8 + s);
    return value;
  endfunction

  task automatic test_regs();
    bit [31:0] data;
    bit [31:0] old_value;
    bit err;
    bit stop;
    bit [15:0] holes[] = '{
        16'h08C,
        16'h0FC,
        16'h05C,
        16'h06C,
        16'h12C,
        16'h13C,
        16'h300,
        16'hFFC,
        16'h005,
        16'h1038,
        16'h103C,
        16'h1058,
        16'h10FC,
        16'h1128,
        16'h113C,
        16'h1300,
        16'h8FFC,
        16'h9000,
        16'hA004,
        16'hF000,
        16'hFFFC,
        16'h1002
    };

    $display("regs: reset values of the global page");
    foreach (m.gt[i]) rd_expect(16'(m.gt[i].offset), m.gt[i].reset, 0, USER_NS);
    $display("regs: reset values of the context pages");
    for (int x = 0; x < NUM_CTX; x++) begin
      foreach (m.ct[i]) rd_expect(ctx_addr(x, m.ct[i].offset), m.ct[i].reset, 0, USER_SEC);
    end
    $display("regs: binding blocks fail without an owner");
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
        foreach (m.bt[i]) rd_expect(bind_addr(x, s, m.bt[i].offset), 0, 1);
      end
    end
    wr_expect(16'h048, owners_one_to_one(), 0);
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      foreach (m.bt[i]) rd_expect(bind_addr(s, s, m.bt[i].offset), m.bt[i].reset, 0);
    end

    $display("regs: read-write registers");
    foreach (m.gt[i]) begin
      if (m.gt[i].acc != ACC_RW) continue;
      rw_check(16'(m.gt[i].offset), 32'hFFFF_FFFF, m.gt[i].mask);
      rw_check(16'(m.gt[i].offset), 32'h0000_0000, m.gt[i].mask);
      rw_check(16'(m.gt[i].offset), $urandom, m.gt[i].mask);
      wr_expect(16'(m.gt[i].offset), m.gt[i].reset, 0);
    end
    wr_expect(16'h048, owners_one_to_one(), 0);
    for (int x = 0; x < NUM_CTX; x++) begin
      foreach (m.ct[i]) begin
        if (m.ct[i].acc != ACC_RW) continue;
        rw_check(ctx_addr(x, m.ct[i].offset), 32'hFFFF_FFFF, m.ct[i].mask);
        rw_check(ctx_addr(x, m.ct[i].offset), 32'h0000_0000, m.ct[i].mask);
        rw_check(ctx_addr(x, m.ct[i].offset), $urandom, m.ct[i].mask);
        wr_expect(ctx_addr(x, m.ct[i].offset), m.ct[i].reset, 0);
      end
    end
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      foreach (m.bt[i]) begin
        rw_check(bind_addr(s, s, m.bt[i].offset), 32'hFFFF_FFFF, m.bt[i].mask);
        rw_check(bind_addr(s, s, m.bt[i].offset), 32'h0000_0000, m.bt[i].mask);
        rw_check(bind_addr(s, s, m.bt[i].offset), $urandom, m.bt[i].mask);
      end
    end

    $display("regs: read-only registers");
    ctx_halted = 8'h5A;
    job_running = 8'h3C;
    reset_busy = 8'h81;
    idle = 1'b0;
    for (int x = 0; x < NUM_CTX; x++) begin
      fault_info[x] = '{
          code: fault_code_e'(x),
          desc: desc_err_e'(x % 6),
          addr: {8'(x + 1), $urandom}
      };
      ring_cons[x] = 16'($urandom);
    end
    @(negedge clk);
    foreach (m.gt[i]) begin
      if (m.gt[i].acc != ACC_RO) continue;
      rd(16'(m.gt[i].offset), old_value, err);
      wr_expect(16'(m.gt[i].offset), ~old_value, 1);
      rd_expect(16'(m.gt[i].offset), old_value, 0);
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      foreach (m.ct[i]) begin
        if (m.ct[i].acc != ACC_RO) continue;
        rd(ctx_addr(x, m.ct[i].offset), old_value, err);
        wr_expect(ctx_addr(x, m.ct[i].offset), ~old_value, 1);
        rd_expect(ctx_addr(x, m.ct[i].offset), old_value, 0);
      end
    end
    rd_expect(16'h008, 0, 0);
    rd_expect(ctx_addr(1, 'h01C), 32'h2, 0);
    rd_expect(ctx_addr(7, 'h01C), 32'h4, 0);
    idle = 1'b1;
    ctx_halted = '0;
    job_running = '0;
    reset_busy = '0;

    $display("regs: write-1-to-clear status and counters");
    underrun_evt[0]   = 1'b1;
    frame_done_evt[1] = 1'b1;
    @(negedge clk);
    underrun_evt   = '0;
    frame_done_evt = '0;
    rd_expect(16'h030, 32'h9, 0);
    rd_expect(16'h028, 32'h1, 0);
    rd_expect(16'h03C, 32'h0001_0000, 0);
    wr_expect(16'h030, 32'h1, 0);
    rd_expect(16'h030, 32'h8, 0);
    fork
      wr_expect(16'h030, 32'h8, 0);
      begin
        @(negedge clk);
        frame_done_evt[1] = 1'b1;
        @(negedge clk);
        frame_done_evt[1] = 1'b0;
      end
    join
    rd_expect(16'h030, 32'h8, 0);
    wr_expect(16'h034, 32'hF, 0);
    check(irq, "o_irq with FRAME1 set and enabled");
    wr_expect(16'h030, 32'hF, 0);
    check(!irq, "o_irq after clearing");
    repeat (261) begin
      underrun_evt[1] = 1'b1;
      @(negedge clk);
    end
    underrun_evt[1] = 1'b0;
    rd_expect(16'h02C, 32'd261, 0);
    wr_expect(16'h02C, 32'h0, 0, PRIV_SEC, 4'b0001);
    rd_expect(16'h02C, 32'h100, 0);
    wr_expect(16'h02C, 32'h0, 0, PRIV_SEC, 4'b0000);
    rd_expect(16'h02C, 32'h100, 0);
    fork
      wr_expect(16'h02C, 32'h0, 0);
      begin
        @(negedge clk);
        underrun_evt[1] = 1'b1;
        @(negedge clk);
        underrun_evt[1] = 1'b0;
      end
    join
    rd_expect(16'h02C, 32'h1, 0);
    wr_expect(16'h02C, 32'hFFFF_FFFF, 0);
    rd_expect(16'h02C, 32'h0, 0);
    wr_expect(16'h030, 32'hF, 0);

    frame_done_evt[0] = 1'b1;
    repeat (65538) @(negedge clk);
    frame_done_evt[0] = 1'b0;
    rd_expect(16'h03C, 32'h0002_0002, 0);
    wr_expect(16'h030, 32'hF, 0);

    job_done_evt[2] = 1'b1;
    fault_evt[2] = 1'b1;
    reset_done_evt[2] = 1'b1;
    @(negedge clk);
    job_done_evt = '0;
    fault_evt = '0;
    reset_done_evt = '0;
    rd_expect(ctx_addr(2, 'h020), 32'h7, 0);
    rd_expect(ctx_addr(3, 'h020), 32'h0, 0);
    wr_expect(ctx_addr(2, 'h024), 32'h2, 0);
    check(ctx_irq == 8'h04, "o_ctx_irq of context 2");
    wr_expect(ctx_addr(2, 'h020), 32'h2, 0);
    rd_expect(ctx_addr(2, 'h020), 32'h5, 0);
    check(ctx_irq == 8'h00, "o_ctx_irq after clearing FAULT");
    fork
      wr_expect(ctx_addr(2, 'h020), 32'h5, 0);
      begin
        @(negedge clk);
        job_done_evt[2] = 1'b1;
        @(negedge clk);
        job_done_evt[2] = 1'b0;
      end
    join
    rd_expect(ctx_addr(2, 'h020), 32'h1, 0);
    wr_expect(ctx_addr(2, 'h020), 32'h7, 0);

    $display("regs: write-1-to-set requests, reset request and doorbell");
    wr_expect(16'h038, 32'h3, 0);
    rd_expect(16'h038, 32'h3, 0);
    pose_flip = 2'b11;
    @(negedge clk);
    pose_flip = 2'b00;
    rd_expect(16'h038, 32'h0, 0);
    wr_expect(ctx_addr(5, 'h054), 32'h2, 0);
    rd_expect(ctx_addr(5, 'h054), 32'h2, 0);
    rd_expect(ctx_addr(4, 'h054), 32'h0, 0);
    rd_expect(16'h038, 32'h0, 0);
    bind_flip = 2'b10;
    @(negedge clk);
    bind_flip = 2'b00;
    rd_expect(ctx_addr(5, 'h054), 32'h0, 0);
    wr_expect(ctx_addr(4, 'h028), 32'h1, 0);
    check(ctx_reset_req == 8'h10, "reset request pulse of context 4");
    @(negedge clk);
    check(ctx_reset_req == 8'h00, "reset request is one cycle");
    reset_busy[4] = 1'b1;
    @(negedge clk);
    rd_expect(ctx_addr(4, 'h028), 32'h1, 0);
    wr_expect(ctx_addr(4, 'h028), 32'h1, 0);
    check(ctx_reset_req == 8'h00, "reset request ignored while resetting");
    reset_busy[4] = 1'b0;
    wr_expect(ctx_addr(4, 'h028), 32'h0, 0);
    check(ctx_reset_req == 8'h00, "writing 0 to C_RESET requests nothing");
    wr_expect(ctx_addr(6, 'h04C), 32'h1234, 0);
    check(doorbell == 8'h40, "doorbell pulse of context 6");
    check(ring[6].prod == 16'h1234, "RING_PROD of context 6");
    ctx_clear[6] = 1'b1;
    @(negedge clk);
    ctx_clear[6] = 1'b0;
    rd_expect(ctx_addr(6, 'h04C), 32'h0, 0);

    $display("regs: byte strobes");
    repeat (600) begin
      int               r = $urandom_range(2);
      reg_desc_t        d;
      bit        [15:0] addr;
      int               x = $urandom_range(NUM_CTX - 1);
      if (r == 0) begin
        d = pick(m.gt);
        addr = 16'(d.offset);
      end else if (r == 1) begin
        d = pick(m.ct);
        addr = ctx_addr(x, d.offset);
      end else begin
        d = pick(m.bt);
        addr = bind_addr(x, x, d.offset);
      end
      if (d.acc != ACC_RW || d.offset == 'h048 && r == 0) continue;
      rw_check(addr, $urandom, d.mask, 4'($urandom));
    end

    $display("regs: unmapped addresses");
    foreach (holes[i]) begin
      bit [15:0] addr = holes[i];
      rd_expect(addr, 0, 1);
      wr_expect(addr, $urandom, 1);
    end
    repeat (400) begin
      bit [15:0] addr = 16'($urandom);
      reg_desc_t d;
      if (m.lookup(addr, d)) continue;
      rd_expect(addr, 0, 1);
      wr_expect(addr, $urandom, 1);
    end

    $display("regs: random traffic with events, flips and status changes");
    random_events = 1;
    random_flips = 1;
    random_hw = 1;
    repeat (4000) random_access(0);
    random_events = 0;
    random_flips = 0;
    random_hw = 0;
    @(negedge clk);
    capture = '0;
    underrun_evt = '0;
    frame_done_evt = '0;
    job_done_evt = '0;
    fault_evt = '0;
    reset_done_evt = '0;
    ctx_clear = '0;
    pose_flip = '0;
    bind_flip = '0;

    $display("regs: access in the first cycle after reset");
    apply_reset(3);
    wr_expect(16'h004, 32'h5, 0);
    rd_expect(16'h004, 32'h5, 0);
    apply_reset(2);
    rd_expect(16'h004, 32'h0, 0);
    apply_reset(1);
    rd_expect(ctx_addr(0, 'h004), 32'h0000_FF01, 0);

    $display("regs: reset in mid-traffic");
    for (int iteration = 0; iteration < 12; iteration++) begin
      stop = 0;
      random_events = 1;
      fork
        begin
          while (!stop) random_access(0);
        end
        begin
          repeat (5 + 3 * iteration + $urandom_range(3)) @(negedge clk);
          $display("regs: reset with psel %b penable %b", psel, penable);
          rst_n = 1'b0;
          stop  = 1;
        end
      join
      random_events = 0;
      underrun_evt = '0;
      frame_done_evt = '0;
      job_done_evt = '0;
      fault_evt = '0;
      reset_done_evt = '0;
      ctx_clear = '0;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      rd_expect(16'h000, 32'h534C_0100, 0, USER_NS);
      foreach (m.gt[i]) begin
        if (m.gt[i].acc == ACC_RW) rd_expect(16'(m.gt[i].offset), m.gt[i].reset, 0);
      end
      for (int x = 0; x < NUM_CTX; x++) begin
        foreach (m.ct[i]) begin
          if (m.ct[i].acc == ACC_RW) rd_expect(ctx_addr(x, m.ct[i].offset), m.ct[i].reset, 0);
        end
      end
    end
  endtask

  task automatic test_access();
    bit [31:0] data;
    bit        err;
    int        policy_regs  [] = '{'h004, 'h008, 'h00C, 'h010, 'h018};
    bit [ 7:0] bad_masks    [] = '{8'h00, 8'h01, 8'h02, 8'h80, 8'h10};
    bit [ 7:0] good_masks   [] = '{8'h03, 8'h81, 8'hFF, 8'h0C};
    int        glb_read_only[] = '{'h000, 'h008, 'h03C};
    int        ctx_read_only[] = '{'h01C, 'h02C, 'h030, 'h034, 'h050};

    $display("access: setup, slot s owned by context s, context 1 non-secure");
    wr_expect(16'h048, owners_one_to_one(), 0);
    wr_expect(ctx_addr(1, 'h008), 32'h0000_0223, 0);

    $display("access: global page writes need a privileged access");
    wr_expect(16'h004, 32'h1, 1, USER_SEC);
    wr_expect(16'h004, 32'h1, 1, USER_NS);
    rd_expect(16'h004, 32'h0, 0, USER_NS);
    wr_expect(16'h004, 32'h1, 0, PRIV_NS);
    rd_expect(16'h004, 32'h1, 0, USER_NS);
    wr_expect(16'h100, 32'h1234_5678, 1, USER_SEC);
    rd_expect(16'h100, 32'h0, 0, USER_NS);
    wr_expect(16'h038, 32'h1, 1, USER_NS);
    check(pose_pending == 2'b00, "failed POSE_COMMIT left no request");
    wr_expect(16'h048, 32'h0, 1, USER_SEC);
    rd_expect(16'h048, owners_one_to_one(), 0, USER_NS);
    wr_expect(16'h030, 32'hF, 1, USER_NS);
    wr_expect(16'h028, 32'h0, 1, USER_NS);

    $display("access: DISP_SECURE needs a secure privileged write");
    wr_expect(16'h020, 32'h1, 1, PRIV_NS);
    wr_expect(16'h020, 32'h1, 1, USER_SEC);
    rd_expect(16'h020, 32'h0, 0, USER_NS);
    wr_expect(16'h020, 32'h1, 0, PRIV_SEC);
    rd_expect(16'h020, 32'h1, 0, USER_NS);
    check(glb.disp_secure, "o_glb.disp_secure");

    $display("access: a secure context page needs a secure access");
    rd_expect(ctx_addr(0, 'h014), 32'h0, 1, PRIV_NS);
    wr_expect(ctx_addr(0, 'h014), 32'hCAFE_F00D, 1, PRIV_NS);
    wr_expect(ctx_addr(0, 'h04C), 32'h5, 1, PRIV_NS);
    check(doorbell == '0, "failed doorbell write rang no doorbell");
    wr_expect(ctx_addr(0, 'h028), 32'h1, 1, PRIV_NS);
    check(ctx_reset_req == '0, "failed C_RESET write requested no reset");
    wr_expect(ctx_addr(0, 'h054), 32'h3, 1, PRIV_NS);
    check(bind_pending == '0, "failed C_BIND_COMMIT left no request");
    rd_expect(bind_addr(0, 0, 'h04), 32'h0, 1, PRIV_NS);
    rd_expect(ctx_addr(0, 'h014), 32'h0, 0, USER_SEC);
    wr_expect(ctx_addr(0, 'h014), 32'hCAFE_F00D, 0, USER_SEC);
    rd_expect(ctx_addr(0, 'h014), 32'hCAFE_F00D, 0, USER_SEC);
    rd_expect(ctx_addr(1, 'h008), 32'h0000_0223, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h014), 32'h1111_2222, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h014), 32'h3333_4444, 0, USER_SEC);
    rd_expect(ctx_addr(1, 'h014), 32'h3333_4444, 0, USER_NS);

    $display("access: policy registers need a privileged access");
    foreach (policy_regs[i]) begin
      int offset = policy_regs[i];
      bit [31:0] value = (offset == 'h004) ? 32'h0001_0F07 :
                         (offset == 'h008) ? 32'h0000_0245 : 32'h0000_1357;
      rd(ctx_addr(1, offset), data, err, USER_NS);
      wr_expect(ctx_addr(1, offset), value, 1, USER_NS);
      rd_expect(ctx_addr(1, offset), data, 0, USER_NS);
      wr_expect(ctx_addr(1, offset), value, 0, PRIV_NS);
      rd_expect(ctx_addr(1, offset), value, 0, USER_NS);
    end
    wr_expect(ctx_addr(1, 'h000), 32'h0, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h024), 32'h7, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h040), 32'hFFFF_FFC0, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h04C), 32'h0000_0010, 0, USER_NS);
    check(doorbell == 8'h02, "doorbell of context 1");

    $display("access: C_STREAM while the context is open");
    wr_expect(ctx_addr(1, 'h000), 32'h1, 0, USER_NS);
    check(ctx_cfg[1].open, "context 1 open");
    wr_expect(ctx_addr(1, 'h008), 32'h0000_0277, 1, PRIV_NS);
    wr_expect(ctx_addr(1, 'h008), 32'h0000_0277, 1, PRIV_SEC);
    rd_expect(ctx_addr(1, 'h008), 32'h0000_0245, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h004), 32'h0001_0303, 0, PRIV_NS);
    wr_expect(ctx_addr(1, 'h000), 32'h0, 0, USER_NS);
    wr_expect(ctx_addr(1, 'h008), 32'h0000_0277, 0, PRIV_NS);
    rd_expect(ctx_addr(1, 'h008), 32'h0000_0277, 0, USER_NS);

    $display("access: way masks with fewer than two ways");
    foreach (bad_masks[i]) begin
      bit [7:0] mask = bad_masks[i];
      wr_expect(ctx_addr(1, 'h004), {15'd0, 1'b1, mask, 8'd4}, 1, PRIV_NS);
      wr_expect(ctx_addr(1, 'h004), {16'd0, mask, 8'd0}, 1, PRIV_NS, 4'b0010);
      rd_expect(ctx_addr(1, 'h004), 32'h0001_0303, 0, USER_NS);
    end
    foreach (good_masks[i]) begin
      bit [7:0] mask = good_masks[i];
      wr_expect(ctx_addr(1, 'h004), {15'd0, 1'b1, mask, 8'd4}, 0, PRIV_NS);
      rd_expect(ctx_addr(1, 'h004), {15'd0, 1'b1, mask, 8'd4}, 0, USER_NS);
    end
    wr_expect(ctx_addr(1, 'h004), 32'h0000_0009, 0, PRIV_NS, 4'b1101);
    rd_expect(ctx_addr(1, 'h004), 32'h0000_0C09, 0, USER_NS);

    $display("access: binding blocks of slots the context does not own");
    rd_expect(bind_addr(2, 3, 'h04), 32'h0, 1);
    wr_expect(bind_addr(2, 3, 'h04), 32'h0000_1000, 1);
    rd_expect(bind_addr(3, 3, 'h04), 32'h0, 0);
    wr_expect(bind_addr(3, 3, 'h04), 32'h0000_1000, 0);
    rd_expect(bind_addr(3, 3, 'h04), 32'h0000_1000, 0);
    wr_expect(bind_addr(3, 3, 'h00), 32'h0000_0001, 0);
    wr_expect(ctx_addr(2, 'h054), 32'h1, 0);
    wr_expect(16'h048, owners_one_to_one() & ~32'h0000_8000, 0);
    check(!slot_owner[3].valid && slot_owner[3].ctx == 3, "slot 3 owner cleared");
    rd_expect(bind_addr(3, 3, 'h04), 32'h0, 1);
    wr_expect(bind_addr(3, 3, 'h24), 32'hFFFF_FFFF, 1);
    wr_expect(16'h048, (owners_one_to_one() & ~32'h0000_F000) | 32'h0000_A000, 0);
    rd_expect(bind_addr(2, 3, 'h04), 32'h0, 0);
    rd_expect(bind_addr(3, 3, 'h04), 32'h0, 1);
    rd_expect(bind_addr(2, 2, 'h04), 32'h0, 0);
    wr_expect(16'h048, owners_one_to_one(), 0);

    $display("access: PROTECT from a context that is not secure");
    wr_expect(bind_addr(1, 1, 'h00), 32'h0000_0021, 1, USER_NS);
    wr_expect(bind_addr(1, 1, 'h00), 32'h0000_0021, 1, PRIV_SEC);
    rd_expect(bind_addr(1, 1, 'h00), 32'h0, 0, USER_NS);
    wr_expect(bind_addr(1, 1, 'h00), 32'h0000_0021, 0, PRIV_SEC, 4'b1110);
    wr_expect(bind_addr(1, 1, 'h00), 32'h0000_0013, 0, USER_NS);
    rd_expect(bind_addr(1, 1, 'h00), 32'h0000_0013, 0, USER_NS);
    wr_expect(bind_addr(0, 0, 'h00), 32'h0000_0021, 0, USER_SEC);
    rd_expect(bind_addr(0, 0, 'h00), 32'h0000_0021, 0, USER_SEC);

    $display("access: writes to read-only registers");
    foreach (glb_read_only[i]) begin
      int offset = glb_read_only[i];
      wr_expect(16'(offset), 32'hFFFF_FFFF, 1, PRIV_SEC);
    end
    rd_expect(16'h000, 32'h534C_0100, 0, USER_NS);
    foreach (ctx_read_only[i]) begin
      int offset = ctx_read_only[i];
      wr_expect(ctx_addr(0, offset), 32'hFFFF_FFFF, 1, PRIV_SEC);
      wr_expect(ctx_addr(1, offset), 32'hFFFF_FFFF, 1, PRIV_NS);
    end

    $display("access: unmapped addresses");
    rd_expect(16'h9000, 32'h0, 1, PRIV_SEC);
    wr_expect(16'h9004, 32'h1, 1, PRIV_SEC);
    rd_expect(16'h1128, 32'h0, 1, PRIV_SEC);
    wr_expect(16'h012C, 32'h1, 1, PRIV_SEC);

    $display("access: random accesses against the model");
    random_hw = 1;
    repeat (3000) random_access(0);
    random_hw = 0;
  endtask

  // commit write and flip with the flip offset cycles from the write's access cycle
  task automatic commit_flip(input bit is_bind, input int eye, input bit [15:0] addr,
                             input bit [31:0] data, input int offset);
    fork
      wr_expect(addr, data, 0);
      begin
        repeat (offset + 1) @(negedge clk);
        if (is_bind) bind_flip[eye] = 1'b1;
        else pose_flip[eye] = 1'b1;
        @(negedge clk);
        bind_flip = '0;
        pose_flip = '0;
      end
    join
  endtask

  task automatic flip(input bit is_bind, input int eye);
    if (is_bind) bind_flip[eye] = 1'b1;
    else pose_flip[eye] = 1'b1;
    @(negedge clk);
    bind_flip = '0;
    pose_flip = '0;
  endtask

  // H0 of a layer in the pose bank now in use
  function automatic bit [31:0] live_h0(int eye, int layer);
    return pose_out[eye][pose_bank[eye]][layer].h[0];
  endfunction

  // read STATUS and check the eye's pending binding commit bit
  task automatic expect_bind_status(input int eye, input bit expected, input string msg);
    bit [31:0] data;
    bit        err;
    rd(16'h008, data, err);
    check(!err && data[1+eye] == expected, $sformatf("%s: STATUS %h", msg, data));
  endtask

  // toggle ENABLE or MESH of a slot's shadow binding in its owner's page
  task automatic toggle_ctrl(input int s, input bit [31:0] bits);
    bit [31:0] data;
    bit        err;
    rd(16'(bind_addr(s, s, 'h00)), data, err);
    check(!err, "control word read");
    wr_expect(16'(bind_addr(s, s, 'h00)), data ^ bits, 0);
  endtask

  function automatic bit [31:0] live_border(int eye, int layer);
    return bind_out[eye][bind_bank[eye]][layer].border;
  endfunction

  task automatic test_commit();
    bit [15:0] h0;
    bit [15:0] border;
    bit [15:0] commit;
    bit [ 7:0] key;

    wr_expect(16'h048, owners_one_to_one(), 0);
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      int layer = 1 + eye;
      int s = 4 * eye + layer;
      h0 = 16'('h100 + 'h40 * s);

      $display("commit: pose eye %0d, commit one cycle before the flip", eye);
      wr_expect(h0, 32'hA000_0001, 0);
      wr_expect(16'(h0 + 'h24), 32'h0010_0020, 0);
      wr_expect(16'(h0 + 'h28), 32'h0110_0220, 0);
      commit_flip(0, eye, 16'h038, 32'(1 << eye), 1);
      check(live_h0(eye, layer) == 32'hA000_0001, "pose taken by the next flip");
      check(!pose_pending[eye], "pose request cleared by the flip");
      check(pose_out[eye][pose_bank[eye]][layer].x1 == 12'h220, "RECT1 x1 taken");

      $display("commit: pose eye %0d, commit in the flip cycle", eye);
      wr_expect(h0, 32'hA000_0002, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA000_0003, 0);
      commit_flip(0, eye, 16'h038, 32'(1 << eye), 0);
      check(live_h0(eye, layer) == 32'hA000_0003, "flip takes the shadow before the cycle");
      check(pose_pending[eye], "request of the flip cycle still pending");
      wr_expect(h0, 32'hA000_0004, 0);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA000_0004, "pending request taken by the next flip");
      check(!pose_pending[eye], "request cleared");

      $display("commit: pose eye %0d, commit one cycle after the flip", eye);
      wr_expect(16'h038, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA000_0005, 0);
      commit_flip(0, eye, 16'h038, 32'(1 << eye), -1);
      check(live_h0(eye, layer) == 32'hA000_0005, "flip before the request");
      check(pose_pending[eye], "request after the flip pending");
      wr_expect(h0, 32'hA000_0006, 0);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA000_0006, "request taken by the following flip");

      $display("commit: pose eye %0d, shadow write in the flip cycle", eye);
      wr_expect(h0, 32'hA000_0007, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      fork
        wr_expect(h0, 32'hA000_0008, 0);
        begin
          @(negedge clk);
          pose_flip[eye] = 1'b1;
          @(negedge clk);
          pose_flip = '0;
        end
      join
      check(live_h0(eye, layer) == 32'hA000_0007, "flip copies the value before the write");
      check(!pose_pending[eye], "no request left");
      wr_expect(16'h038, 32'(1 << eye), 0);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA000_0008, "written value taken by the next commit");

      $display("commit: pose eye %0d, two requests before one flip", eye);
      wr_expect(h0, 32'hA000_0009, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA000_000A, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      key = 8'(pose_bank[eye]);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA000_000A, "one commit of the values at the flip");
      check(!pose_pending[eye] && pose_bank[eye] != key[0], "one bank change, no request left");
      check(pose_out[eye][!pose_bank[eye]][layer].h[0] == 32'hA000_0008, "other bank kept");

      $display("commit: binding eye %0d, commit one cycle before the flip", eye);
      border = 16'(bind_addr(s, s, 'h24));
      commit = 16'(ctx_addr(s, 'h054));
      key = bind_out[eye][bind_bank[eye]][layer].surface;
      wr_expect(border, 32'hB000_0001, 0);
      wr_expect(16'(bind_addr(s, s, 'h04)), 32'h0004_0000, 0);
      commit_flip(1, eye, commit, 32'(1 << eye), 1);
      check(live_border(eye, layer) == 32'hB000_0001, "binding taken by the next flip");
      check(bind_out[eye][bind_bank[eye]][layer].base == 40'h0004_0000, "base taken");
      check(
          bind_out[eye][bind_bank[eye]][layer].surface != key &&
            bind_out[eye][bind_bank[eye]][layer].surface[7:5] == 3'(s),
          "new key of the slot");
      check(!bind_pending[eye], "binding request cleared");

      $display("commit: binding eye %0d, commit in the flip cycle", eye);
      wr_expect(border, 32'hB000_0002, 0);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(border, 32'hB000_0003, 0);
      commit_flip(1, eye, 16'(ctx_addr(s, 'h054)), 32'(1 << eye), 0);
      check(live_border(eye, layer) == 32'hB000_0003, "binding flip takes the shadow");
      check(bind_pending[eye], "binding request of the flip cycle pending");
      wr_expect(border, 32'hB000_0004, 0);
      flip(1, eye);
      check(live_border(eye, layer) == 32'hB000_0004, "pending binding request taken");

      $display("commit: binding eye %0d, commit one cycle after the flip", eye);
      wr_expect(commit, 32'(1 << eye), 0);
      commit_flip(1, eye, commit, 32'(1 << eye), -1);
      check(bind_pending[eye], "binding request after the flip pending");
      flip(1, eye);
      check(!bind_pending[eye], "binding request taken");

      $display("commit: binding eye %0d, shadow write in the flip cycle", eye);
      wr_expect(border, 32'hB000_0005, 0);
      wr_expect(commit, 32'(1 << eye), 0);
      key = bind_out[eye][bind_bank[eye]][layer].surface;
      fork
        wr_expect(16'(bind_addr(s, s, 'h10)), 32'h0100_0200, 0);
        begin
          @(negedge clk);
          bind_flip[eye] = 1'b1;
          @(negedge clk);
          bind_flip = '0;
        end
      join
      check(bind_out[eye][bind_bank[eye]][layer].width == 13'd0,
            "size written in the flip cycle not taken");
      check(bind_out[eye][bind_bank[eye]][layer].surface == key, "surface key before the write");
      wr_expect(commit, 32'(1 << eye), 0);
      flip(1, eye);
      check(bind_out[eye][bind_bank[eye]][layer].width == 13'h200, "size taken by the next flip");
      check(bind_out[eye][bind_bank[eye]][layer].surface == key + 8'd1,
            "surface key after the write");

      $display("commit: binding eye %0d, requests from two contexts before one flip", eye);
      wr_expect(16'(ctx_addr(4 * eye, 'h054)), 32'(1 << eye), 0);
      wr_expect(border, 32'hB000_0006, 0);
      wr_expect(16'(ctx_addr(s, 'h054)), 32'(1 << eye), 0);
      key = 8'(bind_bank[eye]);
      flip(1, eye);
      check(live_border(eye, layer) == 32'hB000_0006, "one binding commit at the flip");
      check(!bind_pending[eye] && bind_bank[eye] != key[0], "one binding bank change");
    end

    for (int eye = 0; eye < NUM_EYES; eye++) begin
      int layer = 2 - eye;
      int s = 4 * eye + layer;
      h0 = 16'('h100 + 'h40 * s);
      border = 16'(bind_addr(s, s, 'h24));
      commit = 16'(ctx_addr(s, 'h054));

      $display("commit: eye %0d, pose requested before a warp-mode change waits for it", eye);
      wr_expect(border, 32'hB100_0001, 0);
      toggle_ctrl(s, 32'h10);
      wr_expect(commit, 32'(1 << eye), 0);
      expect_bind_status(eye, 1, "STATUS shows the binding commit pending");
      wr_expect(h0, 32'hA100_0001, 0);
      wr_expect(16'(h0 + 'h28), 32'h0120_0340, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      key = 8'(pose_bank[eye]);
      rd_expect(16'h038, 32'(1 << eye), 0);
      check(!pose_pending[eye], "deferred pose request hidden from the slice starts");
      idle_cycles(20);
      check(pose_bank[eye] == key[0] && !pose_pending[eye], "pose bank held until the frame commit");
      wr_expect(h0, 32'hA100_0002, 0);
      flip(1, eye);
      check(live_border(eye, layer) == 32'hB100_0001, "binding taken at the frame commit");
      expect_bind_status(eye, 0, "STATUS clear after the frame commit");
      check(pose_pending[eye] && pose_bank[eye] == key[0], "pose taken, flip left to the slice start");
      wr_expect(h0, 32'hA100_0003, 0);
      wr_expect(16'(h0 + 'h28), 32'h0000_0000, 0);
      rd_expect(16'h038, 32'(1 << eye), 0);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0002, "slice start uses the shadow of the frame commit");
      check(pose_out[eye][pose_bank[eye]][layer].x1 == 12'h340, "rectangle of the frame commit");
      rd_expect(16'h038, 32'h0, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      check(pose_pending[eye], "request without a binding commit goes to the next slice start");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0003, "later write taken by its own commit");

      $display("commit: eye %0d, pose requested after the frame commit", eye);
      wr_expect(border, 32'hB100_0002, 0);
      wr_expect(commit, 32'(1 << eye), 0);
      flip(1, eye);
      wr_expect(h0, 32'hA100_0004, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      check(pose_pending[eye], "request after the frame commit seen by the next slice start");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0004, "pose taken at the slice start");

      $display("commit: eye %0d, pose requested in the frame commit cycle", eye);
      toggle_ctrl(s, 32'h10);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA100_0005, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA100_0006, 0);
      fork
        wr_expect(16'h038, 32'(1 << eye), 0);
        begin
          @(negedge clk);
          bind_flip[eye] = 1'b1;
          @(negedge clk);
          bind_flip = '0;
        end
      join
      check(pose_pending[eye], "request of the frame commit cycle pending for the slice start");
      wr_expect(h0, 32'hA100_0007, 0);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0007, "later request takes the shadow at the slice start");

      $display("commit: eye %0d, a second frame commit before the slice start", eye);
      toggle_ctrl(s, 32'h10);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA100_0008, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      flip(1, eye);
      wr_expect(h0, 32'hA100_0009, 0);
      toggle_ctrl(s, 32'h10);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      check(pose_pending[eye], "first frame commit's pose still due at the slice start");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0008, "slice start takes the first frame commit's pose");
      check(!pose_pending[eye], "second request waits for its frame commit");
      rd_expect(16'h038, 32'(1 << eye), 0);
      flip(1, eye);
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0009, "second request taken with its binding");

      $display("commit: eye %0d, a binding commit that keeps MESH and ENABLE holds no pose", eye);
      wr_expect(border, 32'hB100_0003, 0);
      wr_expect(commit, 32'(1 << eye), 0);
      expect_bind_status(eye, 0, "STATUS clear for a buffer change");
      check(bind_pending[eye], "buffer change pending for the frame commit");
      wr_expect(h0, 32'hA100_0010, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      check(pose_pending[eye], "pose request seen by the next slice start");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0010, "pose taken before the binding");
      check(live_border(eye, layer) != 32'hB100_0003 && bind_pending[eye],
            "binding still waits for the frame commit");
      flip(1, eye);
      check(live_border(eye, layer) == 32'hB100_0003, "binding taken at the frame commit");

      $display("commit: eye %0d, a shadow written back to the active mode releases the pose", eye);
      toggle_ctrl(s, 32'h10);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA100_0011, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      expect_bind_status(eye, 1, "STATUS shows the warp-mode change");
      check(!pose_pending[eye], "pose request held for the warp-mode change");
      toggle_ctrl(s, 32'h10);
      idle_cycles(2);
      expect_bind_status(eye, 0, "STATUS clear once the shadow keeps the mode");
      check(pose_pending[eye] && bind_pending[eye], "pose released, binding still pending");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_0011, "released request taken at the slice start");
      flip(1, eye);
      check(!bind_pending[eye], "binding taken");

      $display("commit: eye %0d, a dropped binding commit releases the pose request", eye);
      toggle_ctrl(s, 32'h01);
      wr_expect(commit, 32'(1 << eye), 0);
      wr_expect(h0, 32'hA100_000A, 0);
      wr_expect(16'h038, 32'(1 << eye), 0);
      check(!pose_pending[eye], "pose request deferred");
      wr_expect(16'h048, owners_one_to_one() & ~(32'hF << (4 * s)), 0);
      idle_cycles(2);
      expect_bind_status(eye, 0, "binding commit dropped with the slot");
      check(pose_pending[eye], "pose request left for the next slice start");
      flip(0, eye);
      check(live_h0(eye, layer) == 32'hA100_000A, "released request taken");
      wr_expect(16'h048, owners_one_to_one(), 0);
    end

    $display("commit: a context's binding commit moves its own slots only");
    wr_expect(16'(bind_addr(1, 1, 'h24)), 32'hC000_0001, 0);
    wr_expect(16'(bind_addr(2, 2, 'h24)), 32'hC000_0002, 0);
    wr_expect(16'(ctx_addr(1, 'h054)), 32'h1, 0);
    rd_expect(16'(ctx_addr(1, 'h054)), 32'h1, 0);
    rd_expect(16'(ctx_addr(2, 'h054)), 32'h0, 0);
    flip(1, 0);
    check(live_border(0, 1) == 32'hC000_0001, "slot 1 taken on its owner's commit");
    check(live_border(0, 2) != 32'hC000_0002, "slot 2 left alone by another context's commit");
    wr_expect(16'(ctx_addr(5, 'h054)), 32'h1, 0);
    check(!bind_pending[0], "commit of a context without a slot of the eye has no effect");
    wr_expect(16'(ctx_addr(2, 'h054)), 32'h1, 0);
    flip(1, 0);
    check(live_border(0, 1) == 32'hC000_0001, "slot 1 carried over");
    check(live_border(0, 2) == 32'hC000_0002, "slot 2 taken on its owner's commit");

    $display("commit: a slot that changes owner is cleared");
    wr_expect(16'(bind_addr(2, 2, 'h04)), 32'h0123_4540, 0);
    wr_expect(16'(bind_addr(2, 2, 'h10)), 32'h0040_0040, 0);
    wr_expect(16'(bind_addr(2, 2, 'h00)), 32'h0000_0001, 0);
    wr_expect(16'(ctx_addr(2, 'h054)), 32'h1, 0);
    flip(1, 0);
    check(bind_out[0][bind_bank[0]][2].enable, "slot 2 enabled by its first owner");
    key = bind_out[0][bind_bank[0]][2].surface;
    wr_expect(16'(bind_addr(2, 2, 'h24)), 32'hC000_0003, 0);
    wr_expect(16'(ctx_addr(2, 'h054)), 32'h1, 0);
    wr_expect(16'h048, owners_one_to_one() & ~32'h0000_0F00 | 32'h0000_0E00, 0);
    check(!bind_pending[0], "pending commit of the old owner dropped");
    check(!bind_out[0][0][2].enable && !bind_out[0][1][2].enable, "slot disabled in both banks");
    foreach (m.bt[i]) rd_expect(bind_addr(6, 2, m.bt[i].offset), m.bt[i].reset, 0);
    rd_expect(bind_addr(2, 2, 'h04), 32'h0, 1);
    wr_expect(16'(bind_addr(6, 2, 'h24)), 32'hD000_0001, 0);
    wr_expect(16'(ctx_addr(6, 'h054)), 32'h1, 0);
    flip(1, 0);
    check(!bind_out[0][bind_bank[0]][2].enable, "new owner's commit without ENABLE stays disabled");
    check(bind_out[0][bind_bank[0]][2].base == '0 && bind_out[0][bind_bank[0]][2].width == '0,
          "new owner sees none of the old surface");
    check(bind_out[0][bind_bank[0]][2].surface != key, "new owner's binding has a new key");
    wr_expect(16'h048, owners_one_to_one(), 0);

    $display("commit: rewriting a binding with its own value keeps the key");
    wr_expect(16'(bind_addr(3, 3, 'h04)), 32'h0777_0000, 0);
    wr_expect(16'(bind_addr(3, 3, 'h10)), 32'h0020_0030, 0);
    wr_expect(16'(ctx_addr(3, 'h054)), 32'h1, 0);
    flip(1, 0);
    key = bind_out[0][bind_bank[0]][3].surface;
    repeat (3) begin
      wr_expect(16'(bind_addr(3, 3, 'h04)), 32'h0777_0000, 0);
      wr_expect(16'(bind_addr(3, 3, 'h10)), 32'h0020_0030, 0);
      wr_expect(16'(bind_addr(3, 3, 'h00)), 32'h0000_0001, 0);
      wr_expect(16'(ctx_addr(3, 'h054)), 32'h1, 0);
      flip(1, 0);
      check(bind_out[0][bind_bank[0]][3].surface == key, "same surface keeps its key");
    end
    wr_expect(16'(bind_addr(3, 3, 'h08)), 32'h0000_0001, 0);
    wr_expect(16'(ctx_addr(3, 'h054)), 32'h1, 0);
    flip(1, 0);
    check(bind_out[0][bind_bank[0]][3].surface == {key[7:5], 5'(key[4:0] + 1)},
          "changed base takes the next key");

    $display("commit: writeback captures keep the active banks across commits");
    wr_expect(16'(bind_addr(1, 1, 'h24)), 32'hE000_0001, 0);
    wr_expect(16'(ctx_addr(1, 'h054)), 32'h1, 0);
    wr_expect(16'h100 + 16'h40, 32'hE100_0001, 0);
    wr_expect(16'h038, 32'h1, 0);
    flip(1, 0);
    flip(0, 0);
    capture[0] = 1'b1;
    capture_bank[0] = 1'b0;
    @(negedge clk);
    capture = '0;
    wr_expect(16'h100 + 16'h40, 32'hE100_0002, 0);
    wr_expect(16'h038, 32'h1, 0);
    wr_expect(16'(bind_addr(1, 1, 'h24)), 32'hE000_0002, 0);
    wr_expect(16'(ctx_addr(1, 'h054)), 32'h1, 0);
    fork
      flip(1, 0);
      flip(0, 0);
      begin
        capture[0] = 1'b1;
        capture_bank[0] = 1'b1;
        @(negedge clk);
        capture = '0;
      end
    join
    check(live_border(0, 1) == 32'hE000_0002 && live_h0(0, 1) == 32'hE100_0002,
          "display banks take the new commit");
    check(bind_out[0][2][1].border == 32'hE000_0001 && pose_out[0][2][1].h[0] == 32'hE100_0001,
          "first capture keeps the values of its start");
    check(bind_out[0][3][1].border == 32'hE000_0001 && pose_out[0][3][1].h[0] == 32'hE100_0001,
          "capture in a flip cycle takes the values from before the flip");
    key = bind_out[0][2][1].surface;
    wr_expect(16'h048, owners_one_to_one() & ~32'h0000_00F0, 0);
    check(bind_out[0][2][1].border == 32'hE000_0001 && bind_out[0][2][1].surface == key,
          "an owner change leaves the captures alone");
    wr_expect(16'h048, owners_one_to_one(), 0);

    $display("commit: surface keys of two slots of one context, one step per rebind");
    wr_expect(16'h048, owners_one_to_one() & ~32'h000F_0000 | 32'h0008_0000, 0);
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      wr_expect(16'(bind_addr(0, 4 * eye, 'h04)), 32'h0010_0000, 0);
      wr_expect(16'(bind_addr(0, 4 * eye, 'h0C)), 32'h0000_2200, 0);
    end
    wr_expect(16'(ctx_addr(0, 'h054)), 32'h3, 0);
    flip(1, 0);
    flip(1, 1);
    check(bind_out[0][bind_bank[0]][0].surface != bind_out[1][bind_bank[1]][0].surface,
          "same binding in two slots gets two keys");
    key = bind_out[0][bind_bank[0]][0].surface;
    wr_expect(16'(bind_addr(0, 0, 'h04)), 32'h0020_0000, 0);
    wr_expect(16'(bind_addr(0, 0, 'h0C)), 32'h0000_4400, 0);
    wr_expect(16'(bind_addr(0, 0, 'h10)), 32'h0080_0080, 0);
    wr_expect(16'(ctx_addr(0, 'h054)), 32'h1, 0);
    flip(1, 0);
    check(bind_out[0][bind_bank[0]][0].surface == {key[7:5], 5'(key[4:0] + 1)},
          "one key step for a rebind of three writes");

    wr_expect(16'h048, owners_one_to_one(), 0);

    $display("commit: random shadow writes, commits and flips");
    random_flips = 1;
    for (int pct = 5; pct <= 80; pct = pct * 2) begin
      flip_pct = pct;
      repeat (1500) random_access(1);
    end
    random_flips = 0;
    @(negedge clk);
    pose_flip = '0;
    bind_flip = '0;
    capture = '0;
  endtask

  // rebind slot s once with a new base, commit, and flip when the commit may be taken
  task automatic rebind(input int s, input int value, input int wait_max, output int waited);
    int e = s / NUM_LAYERS;
    wr_expect(16'(bind_addr(s, s, 'h04)), 32'(value) << 6, 0);
    wr_expect(16'(ctx_addr(s, 'h054)), 32'(1 << e), 0);
    waited = 0;
    while (!bind_pending[e] && waited < wait_max) begin
      @(negedge clk);
      waited++;
    end
    if (bind_pending[e]) flip(1, e);
  endtask

  task automatic test_sweep();
    int waited;
    bit [7:0] key;
    wr_expect(16'h048, owners_one_to_one(), 0);
    wr_expect(16'(bind_addr(0, 0, 'h00)), 32'h1, 0);
    wr_expect(16'(bind_addr(5, 5, 'h00)), 32'h1, 0);

    $display("sweep: 31 rebinds of slot 0 use fresh keys and need no sweep");
    for (int i = 1; i <= 31; i++) begin
      rebind(0, i, 50, waited);
      check(waited == 0, $sformatf("rebind %0d waited %0d cycles with a fresh key", i, waited));
      check(bind_out[0][bind_bank[0]][0].surface == 8'(i), $sformatf("key after rebind %0d", i));
    end
    check(sweeps_taken > 0, "no sweep ahead of the key wrap");

    $display("sweep: keys wrap, each reuse swept first (%0d sweeps so far)", sweeps_taken);
    for (int i = 32; i <= 100; i++) begin
      rebind(0, i, 2000, waited);
      check(bind_out[0][bind_bank[0]][0].surface == 8'(i % 32), $sformatf("key after rebind %0d", i));
    end

    $display("sweep: a commit waits for a slow sweep");
    sweep_hold = 1;
    idle_cycles(40);
    rebind(0, 101, 300, waited);
    check(waited == 300 && bind_out[0][bind_bank[0]][0].surface != 8'(101 % 32),
          "commit taken before its key was swept");
    check(bind_pending[0] == 0 && m.slot_pending[0], "request held pending");
    sweep_hold = 0;
    waited = 0;
    while (!bind_pending[0] && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    check(bind_pending[0], "commit not released by the sweep answer");
    flip(1, 0);
    check(bind_out[0][bind_bank[0]][0].surface == 8'(101 % 32), "key after the slow sweep");

    $display("sweep: the key passes over a count that a capture in use holds");
    key = bind_out[0][bind_bank[0]][0].surface;
    capture[0] = 1'b1;
    capture_bank[0] = 1'b0;
    @(negedge clk);
    capture = '0;
    capture_busy[0][0] = 1'b1;
    for (int i = 102; i <= 132; i++) begin
      rebind(0, i, 2000, waited);
      check(waited < 2000, $sformatf("rebind %0d beside a capture in use not taken", i));
    end
    check(bind_out[0][bind_bank[0]][0].surface == {key[7:5], 5'(key[4:0] + 31)},
          "31 rebinds beside the capture step the key by one each");
    check(m.next_key(0) == {key[7:5], 5'(key[4:0] + 1)}, "the held key is not the next one");
    rebind(0, 133, 2000, waited);
    check(waited < 2000, "commit held back by a capture in use");
    check(bind_out[0][bind_bank[0]][0].surface == {key[7:5], 5'(key[4:0] + 1)},
          "the key passed over the held count");
    capture_busy[0][0] = 1'b0;
    rebind(0, 134, 2000, waited);
    check(waited < 2000, "commit after the capture was freed not taken");
    check(bind_out[0][bind_bank[0]][0].surface == {key[7:5], 5'(key[4:0] + 2)},
          "key after the capture was freed");

    $display("sweep: two captures in use, the key passes over both counts");
    key = bind_out[0][bind_bank[0]][0].surface;
    capture[0] = 1'b1;
    capture_bank[0] = 1'b1;
    @(negedge clk);
    capture = '0;
    capture_busy[0][1] = 1'b1;
    rebind(0, 135, 2000, waited);
    capture[0] = 1'b1;
    capture_bank[0] = 1'b0;
    @(negedge clk);
    capture = '0;
    capture_busy[0][0] = 1'b1;
    for (int i = 136; i <= 165; i++) begin
      rebind(0, i, 2000, waited);
      check(waited < 2000, $sformatf("rebind %0d beside two captures in use not taken", i));
    end
    check(m.next_key(0) == {key[7:5], 5'(key[4:0] + 2)}, "both held keys passed over");
    rebind(0, 166, 2000, waited);
    check(waited < 2000, "commit held back by two captures in use");
    check(bind_out[0][bind_bank[0]][0].surface == {key[7:5], 5'(key[4:0] + 2)},
          "the key passed over both held counts");
    capture_busy[0] = '0;

    $display("sweep: owner changes step the key once per commit window");
    wr_expect(16'(ctx_addr(5, 'h054)), 32'h2, 0);
    flip(1, 1);
    key = m.surface[5];
    wr_expect(16'h048, owners_one_to_one() & ~32'h00F0_0000 | 32'h0090_0000, 0);
    wr_expect(16'h048, owners_one_to_one(), 0);
    wr_expect(16'(bind_addr(5, 5, 'h00)), 32'h1, 0);
    wr_expect(16'(ctx_addr(5, 'h054)), 32'h2, 0);
    waited = 0;
    while (!bind_pending[1] && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    flip(1, 1);
    check(bind_out[1][bind_bank[1]][1].surface == {key[7:5], 5'(key[4:0] + 1)},
          "two owner changes before a commit step the key once");

    $display("sweep: random traffic with slow answers and captures in use");
    random_flips = 1;
    sweep_latency_max = 40;
    for (int k = 0; k < 6000; k++) begin
      random_access(1);
      if ($urandom_range(99) == 0) capture_busy = 4'($urandom);
    end
    random_flips = 0;
    capture_busy = '0;
    @(negedge clk);
    pose_flip = '0;
    bind_flip = '0;
    capture = '0;
    $display("sweep: %0d sweeps requested, %0d answered", sweeps_taken, sweeps_answered);
    check(sweeps_answered > 50, "too few sweeps");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    $display("csr testbench: test %s", test_name);
    apply_reset(4);
    @(negedge clk);
    case (test_name)
      "regs":   test_regs();
      "access": test_access();
      "commit": test_commit();
      "sweep":  test_sweep();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    idle_cycles(4);
    $display(
        "%0d cycles, %0d accesses (%0d failed as expected by the model), %0d checks, %0d errors",
        cycle_count, accesses, failed_accesses, checks, errors);
    if (errors == 0 && checks > 0 && accesses > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
