// Mesh unit testbench

module slr_mesh_tb;
  import slr_pkg::*;

  localparam int WATCHDOG = 100000;
  localparam int RANDOM_SLOTS = 20000;

  logic                     clk = 1'b0;
  logic                     rst_n;
  glb_cfg_t                 glb;
  bind_set_t                bind_cfg;
  owner_t [NUM_SLOTS_BIND-1:0] slot_owner;
  logic                     pf_valid;
  logic                     pf_ready;
  pf_req_t                  pf_req;
  logic      [NUM_EYES-1:0] pf_done;
  logic                     in_valid;
  logic                     in_ready;
  slot_t                    in_slot;
  logic                     out_valid;
  logic                     out_ready;
  mesh_out_t                out;
  logic                     rd_req_valid;
  rd_req_t                  rd_req;
  logic                     rd_rsp_ready;

  always #1 clk = ~clk;

  slr_mesh u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_glb         (glb),
      .i_bind        (bind_cfg),
      .i_slot_owner  (slot_owner),
      .i_pf_valid    (pf_valid),
      .o_pf_ready    (pf_ready),
      .i_pf          (pf_req),
      .o_pf_done     (pf_done),
      .i_slot_valid  (in_valid),
      .o_slot_ready  (in_ready),
      .i_slot        (in_slot),
      .o_out_valid   (out_valid),
      .i_out_ready   (out_ready),
      .o_out         (out),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(1'b1),
      .o_rd_req      (rd_req),
      .i_rd_rsp_valid(1'b0),
      .o_rd_rsp_ready(rd_rsp_ready),
      .i_rd_rsp      ('0)
  );

  int     errors;
  int     resets;
  longint cyc;
  int     sent;
  int     received;
  int     in_pct;
  int     out_pct;
  int     pf_pct;
  int     pf_sent;
  int     pf_answered;
  int     target;
  int     rt_checked;
  int     be_checked  [4];
  slot_t  exp_q       [$];
  int     pf_expect   [$];
  int     pf_eye_q    [$];

  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s", cyc, what);
      end
    end
  endtask

  // position of one pixel from the sampling rule
  function automatic int position(int coord, bit be, int scale);
    int t;
    t = 2 * coord + 1;
    if (be) begin
      t = t << scale;
    end
    return t * 512;
  endfunction

  function automatic slot_t random_slot();
    slot_t s;
    s = '0;
    s.be = ($urandom_range(0, 2) == 0);
    s.eye = 1'($urandom_range(0, 1));
    s.scale = s.be ? 2'($urandom_range(0, 3)) : 2'd0;
    s.x = COORD_W'(2 * $urandom_range(0, (2160 >> (s.scale + 1)) - 1));
    s.y = COORD_W'(2 * $urandom_range(0, (2160 >> (s.scale + 1)) - 1));
    s.layer = 2'($urandom_range(0, 3));
    s.plane = 1'($urandom_range(0, 1));
    s.bg = ($urandom_range(0, 7) == 0);
    s.fill = ($urandom_range(0, 7) == 0);
    s.mask = 4'($urandom_range(1, 15));
    s.ctx = CTX_W'($urandom_range(0, 7));
    s.tag = TAG_W'($urandom_range(0, 65535));
    s.first = 1'($urandom_range(0, 1));
    s.last = 1'($urandom_range(0, 1));
    s.pose_bank = 1'($urandom_range(0, 1));
    s.bind_bank = 1'($urandom_range(0, 1));
    s.sof = 1'($urandom_range(0, 1));
    s.eol = 1'($urandom_range(0, 1));
    s.eof = 1'($urandom_range(0, 1));
    return s;
  endfunction

  // drive slots and prefetches, keeping each offer until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      pf_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        exp_q.push_back(in_slot);
        sent++;
      end
      if (!in_valid || in_ready) begin
        if ((sent + int'(in_valid && in_ready) < target) && ($urandom_range(0, 99) < in_pct)) begin
          in_valid <= 1'b1;
          in_slot  <= random_slot();
        end else begin
          in_valid <= 1'b0;
        end
      end

      if (pf_valid && pf_ready) begin
        pf_expect.push_back(int'(cyc) + 1);
        pf_eye_q.push_back(int'(pf_req.eye));
        pf_sent++;
      end
      if (!pf_valid || pf_ready) begin
        if ($urandom_range(0, 99) < pf_pct) begin
          pf_req_t r;
          r.eye   = 1'($urandom_range(0, 1));
          r.slice = 8'($urandom_range(0, 134));
          r.bank  = 1'($urandom_range(0, 1));
          pf_valid <= 1'b1;
          pf_req   <= r;
        end else begin
          pf_valid <= 1'b0;
        end
      end

      out_ready <= ($urandom_range(0, 99) < out_pct);
    end
    if (rst_n) begin
      cyc <= cyc + 1;
    end
    if (cyc > WATCHDOG) begin
      $display("ERROR cycle watchdog: %0d cycles", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  // check positions and pass-through against the model
  always @(posedge clk) begin
    if (rst_n) begin
      check(!rd_req_valid, "read request in homography-only mode");
      if (out_valid && out_ready) begin
        slot_t s;
        check(exp_q.size() != 0, "output without input");
        if (exp_q.size() != 0) begin
          s = exp_q.pop_front();
          check(out.slot == s, "slot not passed through unchanged");
          for (int p = 0; p < NUM_PIX; p++) begin
            int want_x;
            int want_y;
            want_x = position(int'(s.x) + p % 2, s.be, int'(s.scale));
            want_y = position(int'(s.y) + p / 2, s.be, int'(s.scale));
            for (int c = 0; c < NUM_CHAN; c++) begin
              if ((int'(out.pos[3*p+c].x) != want_x) || (int'(out.pos[3*p+c].y) != want_y)) begin
                check(0, $sformatf(
                      "sample %0d of (%0d,%0d) be %0d scale %0d: got (%0d,%0d) want (%0d,%0d)",
                      3 * p + c,
                      s.x,
                      s.y,
                      s.be,
                      s.scale,
                      out.pos[3*p+c].x,
                      out.pos[3*p+c].y,
                      want_x,
                      want_y
                      ));
              end
            end
          end
          if (s.be) begin
            be_checked[s.scale]++;
          end else begin
            rt_checked++;
          end
        end
        received++;
      end

      // each accepted prefetch is answered in the next cycle for its eye
      if (pf_done != '0) begin
        check(pf_expect.size() != 0, "prefetch done without a request");
        if (pf_expect.size() != 0) begin
          check(pf_expect[0] == int'(cyc), "prefetch done late");
          check(pf_done == (2'b01 << pf_eye_q[0]), "prefetch done for the wrong eye");
          void'(pf_expect.pop_front());
          void'(pf_eye_q.pop_front());
          pf_answered++;
        end
      end else if (pf_expect.size() != 0) begin
        check(pf_expect[0] > int'(cyc), "prefetch not answered");
      end
    end
  end

  // reset in mid-traffic: nothing offered or taken while it is low, traffic again right after
  task automatic mid_reset();
    $display("cycle %0d: reset in mid-traffic with %0d slots inside", cyc, exp_q.size());
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!out_valid && !in_ready && !pf_ready && (pf_done == '0),
            "a port is active during reset");
    end
    pf_sent -= pf_expect.size();
    exp_q.delete();
    pf_expect.delete();
    pf_eye_q.delete();
    rst_n <= 1'b1;
    resets++;
  endtask

  task automatic run_until_drained();
    while (((sent < target) || (exp_q.size() != 0)) && (cyc < WATCHDOG)) begin
      @(posedge clk);
    end
  endtask

  initial begin
    int start_cycle;
    errors = 0;
    resets = 0;
    cyc = 0;
    sent = 0;
    received = 0;
    pf_sent = 0;
    pf_answered = 0;
    rt_checked = 0;
    be_checked = '{0, 0, 0, 0};
    glb = '0;
    glb.width = 12'd2160;
    glb.height = 12'd2160;
    bind_cfg = '0;
    slot_owner = '0;
    rst_n = 1'b0;
    in_pct = 70;
    out_pct = 60;
    pf_pct = 10;
    target = RANDOM_SLOTS;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // random slots with backpressure on both sides
    $display("random phase: %0d slots", RANDOM_SLOTS);
    while ((sent < target) && (cyc < WATCHDOG)) begin
      repeat (2000) @(posedge clk);
      if (resets == 0) begin
        mid_reset();
      end
      $display("cycle %0d: %0d sent, %0d checked, %0d prefetches answered", cyc, sent, received,
               pf_answered);
      $fflush();
    end
    run_until_drained();

    // full rate: one slot per clock with the output always ready
    pf_pct = 0;
    in_pct = 100;
    out_pct = 100;
    target = received + 3000;
    start_cycle = int'(cyc);
    run_until_drained();
    $display("full rate: 3000 slots in %0d cycles", int'(cyc) - start_cycle);
    check(int'(cyc) - start_cycle <= 3000 + 8, "slot path below one slot per clock");

    repeat (5) @(posedge clk);
    check(cyc < WATCHDOG, "cycle watchdog expired");
    check(pf_answered == pf_sent, "prefetch requests left unanswered");
    check(resets == 1, "the reset in mid-traffic did not run");
    check(
        (rt_checked > 0) && (be_checked[0] > 0) && (be_checked[1] > 0) && (be_checked[2] > 0)
          && (be_checked[3] > 0),
        "a slot kind was not checked");
    $display("%0d display and %0d/%0d/%0d/%0d writeback slots checked, %0d prefetches, %0d errors",
             rt_checked, be_checked[0], be_checked[1], be_checked[2], be_checked[3], pf_answered,
             errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
