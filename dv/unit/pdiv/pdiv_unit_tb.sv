// Perspective divide unit test

module pdiv_unit_tb;

  import slr_pkg::*;

  localparam int NUM_EPOCHS = 8;
  localparam int SLOTS_PER_EPOCH = 1500;
  localparam int WATCHDOG_CYCLES = 300000;

  logic               clk;
  logic               rst_n;
  logic signed [31:0] w_thresh;
  logic               in_valid;
  logic               in_ready;
  xform_out_t         in_data;
  logic               out_valid;
  logic               out_ready;
  pdiv_out_t          out_data;

  slr_pdiv u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_w_thresh (w_thresh),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in       (in_data),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out      (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  pdiv_out_t expected_q      [$];
  int        sent;
  int        checked;
  int        dropped;
  int        errors;
  int        cycles;
  int        in_rate;
  int        rate_cycles;
  int        rate_stalls;
  int        out_rate;
  bit        driving;
  bit        release_pending;

  // coverage of the corners
  int        n_border;
  int        n_sat;
  int        n_lead16;
  int        n_lead57;
  int        n_pow2;
  int        n_at_thresh;
  int        n_above_thresh;
  int        n_real_checked;
  real       worst_real_err;

  function automatic longint sext59(input logic [WF_W-1:0] w);
    return longint'($signed(w));
  endfunction

  function automatic logic [XT_W-1:0] pick_xt();
    case ($urandom_range(
        0, 9
    ))
      0: return {1'b1, {(XT_W - 1) {1'b0}}};
      1: return {1'b0, {(XT_W - 1) {1'b1}}};
      2: return '0;
      3: return '1;
      4: return XT_W'($urandom_range(0, 1 << 24));
      5: return XT_W'(-longint'($urandom_range(0, 1 << 24)));
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic logic [WF_W-1:0] pick_w();
    longint th;
    longint w;
    int     k;
    th = longint'(w_thresh) * (longint'(1) << 26);
    case ($urandom_range(
        0, 15
    ))
      0: w = th;
      1: w = th + 1;
      2: w = th - 1;
      3: w = -longint'({$urandom(), $urandom()} >> 6);
      4: w = 0;
      5: w = (longint'(1) << 16) - 1;
      6: w = longint'(1) << 16;
      7: w = (longint'(1) << 16) + longint'($urandom_range(0, 65535));
      8: w = (longint'(1) << 57) + longint'({$urandom(), $urandom()} >> 7);
      9: w = (longint'(1) << 58) - 1;
      10: begin
        k = $urandom_range(16, 57);
        w = longint'(1) << k;
      end
      11: begin
        k = $urandom_range(16, 57);
        w = (longint'(1) << k) + longint'({$urandom(), $urandom()} >> (64 - k));
      end
      12: w = (longint'(1) << 50) + longint'($signed($urandom()));
      default: w = longint'({$urandom(), $urandom()}) >>> 5;
    endcase
    return WF_W'(w);
  endfunction

  // u and v from the specification, with a plain integer division
  function automatic pdiv_out_t model(input xform_out_t t);
    pdiv_out_t o;
    o.slot = t.slot;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      longint              w;
      longint              th;
      longint              m;
      longint              r;
      int                  n;
      logic signed [127:0] prod;
      logic signed [127:0] half;
      logic signed [127:0] q;
      logic signed [127:0] lim;
      w = sext59(t.trip[s].w);
      th = longint'(w_thresh) * (longint'(1) << 26);
      o.uv[s].u = '0;
      o.uv[s].v = '0;
      o.uv[s].border = (w <= th) || (w < (longint'(1) << 16));
      if (w == th) n_at_thresh++;
      if (w == th + 1) n_above_thresh++;
      if (o.uv[s].border) begin
        n_border++;
        continue;
      end
      n = -1;
      for (int b = 57; b >= 16 && n < 0; b--) if (w[b]) n = b;
      if (n == 16) n_lead16++;
      if (n == 57) n_lead57++;
      m = (n >= 23) ? (w >> (n - 23)) : (w << (23 - n));
      if (m == (longint'(1) << 23)) n_pow2++;
      r   = ((longint'(1) << 47) - 1) / m;
      lim = 128'sd1 <<< 25;
      half = (n > 16) ? (128'sd1 <<< (n - 17)) : 128'sd0;
      for (int c = 0; c < 2; c++) begin
        logic signed [UV_W-1:0] res;
        prod = 128'sd4 * 128'($signed(c == 0 ? t.trip[s].x : t.trip[s].y)) * 128'(r);
        q = (prod + half) >>> (n - 16);
        if (q >= lim) begin
          res = UV_W'(lim - 1);
          n_sat++;
        end else if (q < -lim) begin
          res = UV_W'(-lim);
          n_sat++;
        end else begin
          res = UV_W'(q);
        end
        if (c == 0) o.uv[s].u = res;
        else o.uv[s].v = res;
      end
    end
    return o;
  endfunction

  // compare unsaturated u with X / W in floating point
  task automatic check_real(input xform_out_t t, input pdiv_out_t got);
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      real ideal;
      real err;
      if (got.uv[s].border) continue;
      ideal = real'($signed(t.trip[s].x)) * (2.0 ** 42) / real'(sext59(t.trip[s].w));
      if (ideal > 3.2e7 || ideal < -3.2e7) continue;
      err = real'($signed(got.uv[s].u)) - ideal;
      if (err < 0) err = -err;
      n_real_checked++;
      if (err > worst_real_err) worst_real_err = err;
      if (err > 2.0 + 1.0e-6 * (ideal < 0 ? -ideal : ideal)) begin
        errors++;
        if (errors < 10)
          $display("TEST FAILED: u %0d far from X/W %f", $signed(got.uv[s].u), ideal);
      end
    end
  endtask

  function automatic xform_out_t random_input();
    xform_out_t t;
    t.slot = slot_t'({$urandom(), $urandom(), $urandom()});
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      t.trip[s].x = pick_xt();
      t.trip[s].y = pick_xt();
      t.trip[s].w = pick_w();
    end
    return t;
  endfunction

  xform_out_t sent_q[$];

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
      if (in_ready) begin
        $display("TEST FAILED: input ready in reset");
        errors++;
      end
    end else begin
      // at full rate every offered slot must be taken
      if (driving && in_rate == 100 && out_rate == 100 && in_valid) begin
        rate_cycles++;
        if (!in_ready) rate_stalls++;
      end
      if (in_valid && in_ready) begin
        expected_q.push_back(model(in_data));
        sent_q.push_back(in_data);
        sent++;
      end
      if (!in_valid || in_ready) begin
        in_valid <= driving && ($urandom_range(0, 99) < in_rate);
        in_data  <= random_input();
      end
      if (out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          $display("TEST FAILED: output with nothing expected");
          errors++;
        end else begin
          pdiv_out_t  e;
          xform_out_t t;
          e = expected_q.pop_front();
          t = sent_q.pop_front();
          if (out_data !== e) begin
            errors++;
            if (errors < 10) begin
              $display("TEST FAILED: slot %0d mismatch", checked);
              for (int s = 0; s < NUM_SAMPLES; s++)
              if (out_data.uv[s] !== e.uv[s])
                $display(
                    "  sample %0d W %h Xt %h: got u %h v %h b %0d, expected u %h v %h b %0d",
                    s,
                    t.trip[s].w,
                    t.trip[s].x,
                    out_data.uv[s].u,
                    out_data.uv[s].v,
                    out_data.uv[s].border,
                    e.uv[s].u,
                    e.uv[s].v,
                    e.uv[s].border
                );
            end
          end
          check_real(t, out_data);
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
    dropped = 0;
    errors = 0;
    driving = 0;
    release_pending = 0;
    worst_real_err = 0.0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    w_thresh = 32'h100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      int target;
      case (epoch % 4)
        0: w_thresh = 32'h100;
        1: w_thresh = 32'h0;
        2: w_thresh = -$signed(32'($urandom_range(1, 1 << 30)));
        default: w_thresh = $signed(32'($urandom_range(0, 1 << 30)));
      endcase
      in_rate  = (epoch % 3 == 0) ? 100 : $urandom_range(30, 100);
      out_rate = (epoch % 3 == 0) ? 100 : $urandom_range(20, 100);
      $display("epoch %0d: W_THRESH %h, input rate %0d%%, output ready %0d%%", epoch, w_thresh,
               in_rate, out_rate);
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
    repeat (60) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    dropped = expected_q.size();
    expected_q.delete();
    sent_q.delete();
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

    $display("corners: border %0d, saturated %0d, n=16 %0d, n=57 %0d, m=2^23 %0d", n_border, n_sat,
             n_lead16, n_lead57, n_pow2);
    $display("corners: W at threshold %0d, just above %0d", n_at_thresh, n_above_thresh);
    $display("floating-point check: %0d samples, worst error %f LSB", n_real_checked,
             worst_real_err);
    if (n_border == 0 || n_sat == 0 || n_lead16 == 0 || n_lead57 == 0 || n_pow2 == 0
        || n_at_thresh == 0 || n_above_thresh == 0) begin
      $display("TEST FAILED: a corner was not reached");
      errors++;
    end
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
