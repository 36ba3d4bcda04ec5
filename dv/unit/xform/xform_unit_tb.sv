// Homography unit test

module xform_unit_tb;

  import slr_pkg::*;

  localparam int NUM_EPOCHS = 6;
  localparam int SLOTS_PER_EPOCH = 1500;
  localparam int WATCHDOG_CYCLES = 200000;

  logic       clk;
  logic       rst_n;
  pose_set_t  pose;
  logic       in_valid;
  logic       in_ready;
  mesh_out_t  in_data;
  logic       out_valid;
  logic       out_ready;
  xform_out_t out_data;

  slr_xform u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_pose     (pose),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in       (in_data),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out      (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  xform_out_t expected_q      [$];
  int         sent;
  int         checked;
  int         errors;
  int         cycles;
  int         in_rate;
  int         rate_cycles;
  int         rate_stalls;
  int         out_rate;
  bit         driving;
  bit         release_pending;
  int         dropped;

  // pick a value that is often an extreme
  function automatic logic [31:0] pick32();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h8000_0000;
      1: return 32'h7fff_ffff;
      2: return 32'h0;
      3: return 32'hffff_ffff;
      4: return 32'($signed($urandom_range(0, 65535)) - 32768);
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [POS_W-1:0] pick_pos();
    case ($urandom_range(
        0, 7
    ))
      0: return 26'h200_0000;
      1: return 26'h1ff_ffff;
      2: return 26'h0;
      3: return 26'h3ff_ffff;
      4: return POS_W'($urandom_range(0, 2200 << 12));
      default: return POS_W'($urandom());
    endcase
  endfunction

  // X, Y and W from the specification with 64-bit integers
  function automatic triple_t model(input pose_t p, input pos_t pos);
    longint  h  [9];
    longint  px;
    longint  py;
    longint  x;
    longint  y;
    longint  w;
    triple_t t;
    for (int k = 0; k < 9; k++) h[k] = longint'($signed(p.h[k]));
    px  = longint'(pos.x);
    py  = longint'(pos.y);
    x   = ((h[0] * px + h[1] * py) >>> 2) + h[2] * (longint'(1) << 18);
    y   = ((h[3] * px + h[4] * py) >>> 2) + h[5] * (longint'(1) << 18);
    w   = ((h[6] * px + h[7] * py) >>> 2) + h[8] * (longint'(1) << 26);
    t.x = XT_W'(x >>> 16);
    t.y = XT_W'(y >>> 16);
    t.w = WF_W'(w);
    if ((x >>> 16) != longint'(t.x) || w != longint'(t.w)) begin
      $display("TEST FAILED: model range, X %0d W %0d", x, w);
      errors++;
    end
    return t;
  endfunction

  function automatic mesh_out_t random_input();
    mesh_out_t m;
    m.slot = slot_t'({$urandom(), $urandom(), $urandom()});
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      m.pos[s].x = pick_pos();
      m.pos[s].y = pick_pos();
    end
    return m;
  endfunction

  function automatic xform_out_t expect_of(input mesh_out_t m);
    xform_out_t e;
    e.slot = m.slot;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      e.trip[s] = model(pose[m.slot.eye][m.slot.pose_bank][m.slot.layer], m.pos[s]);
    end
    return e;
  endfunction

  task automatic randomize_pose();
    for (int e = 0; e < NUM_EYES; e++)
      for (int b = 0; b < SET_BANKS; b++)
        for (int l = 0; l < NUM_LAYERS; l++) begin
          for (int k = 0; k < 9; k++) pose[e][b][l].h[k] = pick32();
          pose[e][b][l].x0 = COORD_W'($urandom());
          pose[e][b][l].y0 = COORD_W'($urandom());
          pose[e][b][l].x1 = COORD_W'($urandom());
          pose[e][b][l].y1 = COORD_W'($urandom());
        end
  endtask

  // drive, sink and compare on the clock edge
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d checked", cycles, checked);
      $finish;
    end
    if (!rst_n) begin
      in_valid  <= release_pending;
      in_data   <= random_input();
      out_ready <= 1'b0;
      if (in_ready || out_valid) begin
        $display("TEST FAILED: handshake active in reset");
        errors++;
      end
    end else begin
      // at full rate every offered slot must be taken
      if (driving && in_rate == 100 && out_rate == 100 && in_valid) begin
        rate_cycles++;
        if (!in_ready) rate_stalls++;
      end
      if (in_valid && in_ready) begin
        expected_q.push_back(expect_of(in_data));
        sent++;
      end
      if (!in_valid || in_ready) begin
        if (driving && ($urandom_range(0, 99) < in_rate)) begin
          in_valid <= 1'b1;
          in_data  <= random_input();
        end else begin
          in_valid <= 1'b0;
          in_data  <= random_input();
        end
      end
      if (out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          $display("TEST FAILED: output with nothing expected");
          errors++;
        end else begin
          xform_out_t e;
          e = expected_q.pop_front();
          if (out_data !== e) begin
            errors++;
            if (errors < 10) begin
              $display("TEST FAILED: slot %0d mismatch", checked);
              for (int s = 0; s < NUM_SAMPLES; s++)
              if (out_data.trip[s] !== e.trip[s])
                $display(
                    "  sample %0d got x %h y %h w %h, expected x %h y %h w %h",
                    s,
                    out_data.trip[s].x,
                    out_data.trip[s].y,
                    out_data.trip[s].w,
                    e.trip[s].x,
                    e.trip[s].y,
                    e.trip[s].w
                );
              if (out_data.slot !== e.slot) $display("  slot fields differ");
            end
          end
          checked++;
          if (checked % 1000 == 0) $display("checked %0d slots at cycle %0d", checked, cycles);
        end
      end
      out_ready <= ($urandom_range(0, 99) < out_rate);
    end
  end

  task automatic wait_drain();
    while (expected_q.size() != 0 || in_valid) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  initial begin
    cycles = 0;
    sent = 0;
    checked = 0;
    errors = 0;
    driving = 0;
    release_pending = 0;
    dropped = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    randomize_pose();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      int target;
      randomize_pose();
      in_rate  = (epoch % 3 == 0) ? 100 : $urandom_range(30, 100);
      out_rate = (epoch % 3 == 0) ? 100 : $urandom_range(20, 100);
      $display("epoch %0d: input rate %0d%%, output ready %0d%%", epoch, in_rate, out_rate);
      target  = sent + SLOTS_PER_EPOCH;
      driving = 1;
      while (sent < target) @(posedge clk);
      driving = 0;
      wait_drain();
    end

    // reset in mid-traffic, then accept in the first cycle after it
    $display("reset in mid-traffic");
    in_rate  = 100;
    out_rate = 50;
    driving  = 1;
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    dropped = expected_q.size();
    expected_q.delete();
    repeat (2) @(posedge clk);
    release_pending = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release_pending = 0;
    if (!(in_valid && in_ready)) begin
      $display("TEST FAILED: no transfer in the first cycle after reset");
      errors++;
    end else begin
      $display("transfer accepted in the first cycle after reset");
    end
    begin
      int target;
      target = sent + 500;
      while (sent < target) @(posedge clk);
    end
    driving = 0;
    wait_drain();

    $display("full rate: %0d cycles offered, %0d stalls", rate_cycles, rate_stalls);
    if (rate_cycles == 0 || rate_stalls != 0) begin
      $display("TEST FAILED: not one slot per clock at full rate");
      errors++;
    end
    $display("sent %0d, dropped by reset %0d, checked %0d, errors %0d", sent, dropped, checked,
             errors);
    if (errors == 0 && checked == sent - dropped && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
