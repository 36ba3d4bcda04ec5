// Texel cache unit testbench

module tb_tcache;

  import slr_pkg::*;
  import slr_tb_mem_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int HANG_CYCLES = 20000;
  localparam int NUM_STREAMS = NUM_EYES + NUM_CTX;
  // reads already picked when a context halts may still leave for this long
  localparam int HALT_DRAIN = 40;

  // Stimuli give texel positions in 1/256 texel. They are scaled to the UV format on the way in.
  localparam int STIM_UV_SCALE = 1 << (UV_FRAC - 8);

  // plane of a layer, as the testbench knows it
  typedef struct {
    longint unsigned base;
    int              pitch;
    int              width;
    int              height;
    int              bytes;
    int              ctx;
  } plane_t;

  // read waiting in the memory model
  typedef struct {
    longint unsigned addr;
    int              tag;
    int              ctx;
    longint          due;
    int              id;
  } mem_req_t;

  // slot inside the unit, with what the testbench knew when it entered
  typedef struct {
    pdiv_out_t in;
    int        epoch;
    bit        stopped;
  } sent_t;

  logic                    clk;
  logic                    rst_n;
  glb_cfg_t                glb;
  bind_set_t               bind_cfg;
  ctx_cfg_t  [NUM_CTX-1:0] ctx_cfg;
  logic                    in_valid;
  logic                    in_ready;
  pdiv_out_t               in_data;
  logic                    out_valid;
  logic                    out_ready;
  tex_out_t                out_data;
  logic                    rd_req_valid;
  logic                    rd_req_ready;
  rd_req_t                 rd_req;
  logic                    rd_rsp_valid;
  logic                    rd_rsp_ready;
  rd_rsp_t                 rd_rsp;
  logic      [NUM_CTX-1:0] ctx_rd_ok;
  logic      [NUM_CTX-1:0] ctx_halted;
  logic      [NUM_CTX-1:0] ctx_clear;
  logic      [NUM_CTX-1:0] ctx_busy;
  logic     [NUM_EYES-1:0] lead_low;
  logic      [NUM_CTX-1:0] ctx_limited;
  logic      [NUM_CTX-1:0] ctx_bucket_held;
  logic                    sweep_valid;
  logic      [        7:0] sweep_key;
  logic                    sweep_ready;
  logic                    sweep_done;
  int                      sweep_dones;

  string                   test_name;
  bit                      debug;
  longint                  cycle;
  longint                  last_out_cycle;
  int                      errors;
  int                      slots_out;
  int                      fills_out;
  int                      reads;
  int                      texels_checked;

  // stimulus and expectations per stream (eye 0, eye 1, one per best-effort context)
  pdiv_out_t               stim           [            $];
  sent_t                   expect_q       [  NUM_STREAMS]    [$];
  mem_req_t                mem_q          [            $];
  plane_t                  planes         [            $];
  bit                      tag_out        [NUM_CTX * 256];
  int                      halt_epoch     [      NUM_CTX];
  int                      in_rate;
  int                      out_rate;
  int                      req_rate;
  int                      rsp_rate;
  int                      lat_min;
  int                      lat_max;
  int                      cur_stream;
  bit                      in_quad;
  bit                      hold_in_reset;
  bit                      toggle_rd_ok;
  bit                      err_halted     [      NUM_CTX];
  longint                  halt_since     [      NUM_CTX];
  int                      line_reads     [longint unsigned];
  longint                  reset_cycles;
  int                      reads_ctx      [      NUM_CTX];
  bit                      hold_rsp       [      NUM_CTX];
  bit                      lead_fill_ok   [      NUM_CTX];
  int                      out_stream     [  NUM_STREAMS];

  slr_tcache u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_glb         (glb),
      .i_bind        (bind_cfg),
      .i_ctx_cfg     (ctx_cfg),
      .i_in_valid    (in_valid),
      .o_in_ready    (in_ready),
      .i_in          (in_data),
      .o_out_valid   (out_valid),
      .i_out_ready   (out_ready),
      .o_out         (out_data),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req      (rd_req),
      .i_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp_ready(rd_rsp_ready),
      .i_rd_rsp      (rd_rsp),
      .i_ctx_rd_ok   (ctx_rd_ok),
      .i_ctx_halted  (ctx_halted),
      .i_ctx_clear   (ctx_clear),
      .o_ctx_busy    (ctx_busy),
      .i_lead_low    (lead_low),
      .i_ctx_limited (ctx_limited),
      .i_ctx_held    (ctx_limited),
      .i_ctx_bucket_held(ctx_bucket_held),
      .i_sweep_valid (sweep_valid),
      .i_sweep_key   (sweep_key),
      .o_sweep_ready (sweep_ready),
      .o_sweep_done  (sweep_done)
  );

  // line state and victim of each tag bank, indexed by bank
  slr_tcache_pkg::line_state_e [TC_BANKS-1:0][slr_tcache_pkg::BANK_LINES-1:0] tags_state;
  logic [TC_BANKS-1:0][slr_tcache_pkg::BANK_LINES-1:0][slr_tcache_pkg::PIN_W-1:0] tags_pins;
  logic [TC_BANKS-1:0][slr_tcache_pkg::BANK_LINES-1:0] tags_reuse;
  logic [TC_BANKS-1:0][slr_tcache_pkg::WAY_W-1:0] tags_victim_way;
  logic [TC_BANKS-1:0][slr_tcache_pkg::TAG_ROW_W-1:0] tags_row;

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_tags_probe
    assign tags_state[b] = u_dut.u_tags.g_bank[b].u_bank.state_r;
    assign tags_pins[b] = u_dut.u_tags.g_bank[b].u_bank.pins_r;
    assign tags_reuse[b] = u_dut.u_tags.g_bank[b].u_bank.reuse_r;
    assign tags_victim_way[b] = u_dut.u_tags.g_bank[b].u_bank.victim_way;
    assign tags_row[b] = u_dut.u_tags.g_bank[b].u_bank.row;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // cycle watchdog and hang check
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED %s: cycle watchdog at %0d cycles", test_name, cycle);
      $finish;
    end
    if (pending_slots() != 0 && (cycle - last_out_cycle) > HANG_CYCLES) begin
      for (int q = 0; q < NUM_STREAMS; q++) begin
        if (expect_q[q].size() != 0) $display("stream %0d holds %0d slots", q, expect_q[q].size());
      end
      $display("best-effort groups ready %b, retry held %b, MSHRs %0d", u_dut.be_ready,
               u_dut.retry_held, u_dut.mshr_be_count);
      $display("TEST FAILED %s: no output for %0d cycles with %0d slots inside", test_name,
               HANG_CYCLES, pending_slots());
      $finish;
    end
  end

  // no transfer is offered or taken while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      reset_cycles <= reset_cycles + 1;
      if (in_ready) fail("slot input ready during reset");
      if (out_valid) fail("slot output valid during reset");
      if (rd_req_valid) fail("read request valid during reset");
      if (rd_rsp_ready) fail("read response ready during reset");
    end
  end

  // a context is busy while it has slots that can read inside or reads of a live MSHR out
  always @(posedge clk) begin
    if (rst_n && !hold_in_reset) begin
      bit want_busy[NUM_CTX];
      for (int c = 0; c < NUM_CTX; c++) want_busy[c] = 0;
      for (int q = 0; q < NUM_STREAMS; q++) begin
        foreach (expect_q[q][k]) begin
          // An initializer in a static block runs only once, so assign apart.
          slot_t slot;
          slot = expect_q[q][k].in.slot;
          if (slot.be || (!slot.bg && !slot.fill)) want_busy[slot.ctx] = 1;
        end
      end
      foreach (mem_q[k]) begin
        if (!halted_now(mem_q[k].ctx)) want_busy[mem_q[k].ctx] = 1;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (want_busy[c] && !ctx_busy[c])
          fail($sformatf("context %0d not busy with work inside", c));
      end
    end
  end

  // a context is halted by the fault unit or by an error response of its own
  function automatic bit halted_now(int c);
    return ctx_halted[c] || err_halted[c];
  endfunction

  function automatic int pending_slots();
    int n = 0;
    for (int q = 0; q < NUM_STREAMS; q++) n += expect_q[q].size();
    return n;
  endfunction

  // order is kept per eye for display slots and per context for writeback slots
  function automatic int stream_of(slot_t s);
    return s.be ? NUM_EYES + int'(s.ctx) : int'(s.eye);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // A missed target is reported under its tag and is no error, so that a known-failure
  // entry can excuse that miss and no other failure of the test.
  string target_misses[$];

  function automatic void target_miss(string tag, string msg);
    $display("MISS %s: cycle %0d: %s", tag, cycle, msg);
    slr_tb_miss_pkg::add_tag(target_misses, tag);
  endfunction

  // ------------------------------------------------------------------
  // reference: taps from the specification's rules and memory
  // ------------------------------------------------------------------

  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint floor_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  // a row of the tap's line lies in an error range
  function automatic bit line_has_error(longint unsigned base, int pitch, int ph, int i, int j,
                                        int bytes);
    int tile_w = (bytes == 2) ? 16 : 8;
    int tx = i / tile_w;
    int ty = j / 2;
    longint unsigned row0 = base + longint'(2 * ty) * pitch + longint'(tx) * 32;
    if (resp_of(row0) != 2'b00) return 1;
    if (2 * ty + 1 < ph && resp_of(row0 + pitch) != 2'b00) return 1;
    return 0;
  endfunction

  // Sample i of a group slot is pixel i. Sample 3p + c of a quad slot is
  // pixel p of its quad, which is group pixel 4 quad + p.
  function automatic bit sample_covered(slot_t slot, int s);
    if (slot.group) return slot.mask[s];
    return slot.mask[NUM_PIX*int'(slot.quad)+s/NUM_CHAN];
  endfunction

  task automatic ref_slot(input pdiv_out_t in, output tap_info_t info[NUM_SAMPLES],
                          output bit [31:0] tex[NUM_TEXELS], output bit err_touch);
    bind_t           b;
    bit              yuv;
    bit              chroma;
    int              pw;
    int              ph;
    longint unsigned base;
    b = bind_cfg[in.slot.eye][in.slot.bind_bank][in.slot.layer];
    yuv = (b.fmt == FMT_YUV420);
    chroma = yuv && in.slot.plane;
    pw = chroma ? (int'(b.width) + 1) / 2 : int'(b.width);
    ph = chroma ? (int'(b.height) + 1) / 2 : int'(b.height);
    base = chroma ? b.chroma_base : b.base;
    err_touch = 0;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      longint u = longint'(in.uv[s].u);
      longint v = longint'(in.uv[s].v);
      longint su;
      longint sv;
      longint i0;
      longint j0;
      bit     border = in.uv[s].border;
      if (yuv && (u < 0 || v < 0 || u > 1024 * longint'(b.width) || v > 1024 * longint'(b.height)))
        border = 1;
      if (chroma) begin
        u = floor_div(u + (glb.yuv.site_x ? 512 : 0), 2);
        v = floor_div(v + (glb.yuv.site_y ? 512 : 0), 2);
      end
      su = u - 512;
      sv = v - 512;
      i0 = floor_div(su, 1024);
      j0 = floor_div(sv, 1024);
      info[s].fx = 10'(floor_mod(su, 1024));
      info[s].fy = 10'(floor_mod(sv, 1024));
      info[s].border = border;
      for (int k = 0; k < NUM_TAPS; k++) begin
        longint i = i0 + (k % 2);
        longint j = j0 + (k / 2);
        bit out = (i < 0 || j < 0 || i >= pw || j >= ph);
        info[s].outside[k] = !yuv && out;
        tex[4*s+k] = 0;
        if (yuv) begin
          if (i < 0) i = 0;
          if (i >= pw) i = pw - 1;
          if (j < 0) j = 0;
          if (j >= ph) j = ph - 1;
        end
        if (!border && (yuv || !out) && sample_covered(in.slot, s)) begin
          if (yuv && !chroma) begin
            tex[4*s+k] = 32'(read16(base + longint'(j) * b.pitch + 2 * i));
          end else begin
            tex[4*s+k] = read32(base + longint'(j) * b.pitch + 4 * i);
          end
          if (line_has_error(base, int'(b.pitch), ph, int'(i), int'(j), (yuv && !chroma) ? 2 : 4))
            err_touch = 1;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // slot driver
  // ------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!hold_in_reset) in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        sent_t e;
        e.in = in_data;
        e.epoch = halt_epoch[in_data.slot.ctx];
        e.stopped = halted_now(int'(in_data.slot.ctx));
        expect_q[stream_of(in_data.slot)].push_back(e);
        if (debug)
          $display(
              "[%0d] in x %0d y %0d be %0d ctx %0d layer %0d stream %0d",
              cycle,
              in_data.slot.x,
              in_data.slot.y,
              in_data.slot.be,
              in_data.slot.ctx,
              in_data.slot.layer,
              stream_of(
                  in_data.slot
              )
          );
        in_valid <= 1'b0;
      end
      if ((!in_valid || in_ready) && stim.size() != 0 && ($urandom_range(99) < in_rate)) begin
        in_data  <= stim.pop_front();
        in_valid <= 1'b1;
      end
    end
  end

  // Best-effort read permission: 300 cycles on, 600 off, offset per context.
  // A miss allocated while on is sent within the window below, so a first-row
  // read long after the permission fell shows an MSHR taken without it.
  localparam int RD_OK_WINDOW = 400;
  longint rd_ok_low_since[NUM_CTX];

  always @(posedge clk) begin
    if (toggle_rd_ok) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_cfg[c].be_class) begin
          ctx_rd_ok[c] <= (((cycle + 200 * c) % 900) < 300);
          if (ctx_rd_ok[c] && !(((cycle + 200 * c) % 900) < 300)) rd_ok_low_since[c] <= cycle;
        end
      end
    end
    if (rd_req_valid && rd_req_ready && !rd_req.rt && !rd_req.tag[0] && toggle_rd_ok
        && !ctx_rd_ok[rd_req.ctx] && (cycle - rd_ok_low_since[rd_req.ctx] > RD_OK_WINDOW)) begin
      fail($sformatf(
           "best-effort read of context %0d %0d cycles after its permission fell",
           rd_req.ctx,
           cycle - rd_ok_low_since[rd_req.ctx]
           ));
    end
  end

  // a display slot of a limited context may leave as fill once an eye's lead was low
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (lead_low != '0 && ctx_limited[c]) lead_fill_ok[c] = 1'b1;
    end
  end

  // count sweep completions, and no completion without a sweep
  bit sweep_running;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_running <= 1'b0;
    end else begin
      if (sweep_done) begin
        sweep_dones++;
        if (!sweep_running) fail("sweep done without a sweep running");
        sweep_running <= 1'b0;
      end
      if (sweep_valid && sweep_ready) begin
        if (sweep_running) fail("sweep taken while one runs");
        sweep_running <= 1'b1;
      end
    end
  end

  // every line request takes the set that the specification gives its tile
  always @(posedge clk) begin
    if (rst_n && u_dut.lookup_valid && u_dut.lookup_ready) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        if (u_dut.lookup.req[b].used) begin
          int tx;
          int ty;
          int want;
          tx = int'({u_dut.lookup.req[b].tag.txh, 2'(b >> 2)});
          ty = int'({u_dut.lookup.req[b].tag.tyh, 2'(b)});
          want = spec_set(tx, ty, int'(u_dut.lookup.req[b].tag.surface),
                          int'(u_dut.lookup.req[b].tag.plane));
          if (int'(u_dut.lookup.req[b].set) != want) begin
            fail($sformatf("tile (%0d, %0d) in set %0d, expected %0d", tx, ty,
                           u_dut.lookup.req[b].set, want));
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // output checker
  // ------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= ($urandom_range(99) < out_rate);
      if (out_valid && out_ready) begin
        check_out(out_data);
        last_out_cycle <= cycle;
      end
    end
  end

  task automatic check_out(tex_out_t o);
    int               st = stream_of(o.slot);
    sent_t            e;
    slot_t            exp_slot;
    tap_info_t        info                   [NUM_SAMPLES];
    bit        [31:0] tex                    [ NUM_TEXELS];
    bit               err_touch;
    bit               may_fill;
    int               c;

    slots_out++;
    out_stream[st]++;
    if (expect_q[st].size() == 0) begin
      fail($sformatf("slot out of stream %0d that holds nothing", st));
      return;
    end

    // best-effort groups go out whole, the eyes may interleave at any slot
    if (o.slot.be) begin
      if (in_quad && st != cur_stream) begin
        fail($sformatf("stream %0d interleaved inside a group of stream %0d", st, cur_stream));
      end
      cur_stream = st;
      in_quad = !o.slot.last;
    end

    e = expect_q[st].pop_front();
    exp_slot = e.in.slot;
    c = int'(exp_slot.ctx);
    exp_slot.released = o.slot.released;
    if (o.slot != exp_slot) begin
      if (debug) $display("got %p\nexp %p", o.slot, exp_slot);
      fail($sformatf(
           "stream %0d order: got x %0d y %0d layer %0d plane %0d, expected x %0d y %0d layer %0d plane %0d",
           st,
           o.slot.x,
           o.slot.y,
           o.slot.layer,
           o.slot.plane,
           e.in.slot.x,
           e.in.slot.y,
           e.in.slot.layer,
           e.in.slot.plane
           ));
      return;
    end
    if (e.in.slot.bg) begin
      if (o.slot.fill != e.in.slot.fill) fail("background slot changed its fill flag");
      return;
    end
    if (e.in.slot.fill) begin
      if (!o.slot.fill) fail("fill slot lost its fill flag");
      fills_out++;
      return;
    end

    ref_slot(e.in, info, tex, err_touch);
    may_fill = e.stopped || halted_now(c) || (halt_epoch[c] != e.epoch) || err_touch
        || (!exp_slot.be && lead_fill_ok[c]);
    if (e.stopped && !(o.slot.fill || o.slot.released)) begin
      fail($sformatf("slot of context %0d halted at entry was not released as fill", c));
    end
    if (err_touch && !(o.slot.fill || o.slot.released)) begin
      fail($sformatf(
           "slot at x %0d y %0d on a line with a read error was not released as fill",
           o.slot.x,
           o.slot.y
           ));
    end
    if (o.slot.fill || o.slot.released) begin
      fills_out++;
      if (!may_fill) begin
        fail($sformatf(
             "slot of context %0d at x %0d y %0d released as fill without cause",
             c,
             o.slot.x,
             o.slot.y
             ));
      end
      return;
    end

    for (int s = 0; s < NUM_SAMPLES; s++) begin
      if (o.info[s].border != info[s].border) begin
        fail($sformatf(
             "x %0d y %0d sample %0d border %0d, expected %0d",
             o.slot.x,
             o.slot.y,
             s,
             o.info[s].border,
             info[s].border
             ));
      end
      if (!info[s].border) begin
        if (o.info[s] != info[s]) begin
          fail($sformatf(
               "x %0d y %0d sample %0d tap info %h, expected %h",
               o.slot.x,
               o.slot.y,
               s,
               o.info[s],
               info[s]
               ));
        end
      end
      for (int k = 0; k < NUM_TAPS; k++) begin
        texels_checked++;
        if (o.texel[4*s+k] !== tex[4*s+k]) begin
          fail($sformatf(
               "x %0d y %0d plane %0d sample %0d tap %0d texel %h, expected %h",
               o.slot.x,
               o.slot.y,
               o.slot.plane,
               s,
               k,
               o.texel[4*s+k],
               tex[4*s+k]
               ));
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // memory model: random latency, reordering, backpressure
  // ------------------------------------------------------------------

  // two reads per MSHR at most, under the context's cap and the best-effort cap
  function automatic void check_caps(int c);
    int n_ctx = 1;
    int n_be = ctx_cfg[c].be_class ? 1 : 0;
    foreach (mem_q[k]) begin
      if (mem_q[k].ctx == c) n_ctx++;
      if (ctx_cfg[mem_q[k].ctx].be_class && !halted_now(mem_q[k].ctx)) n_be++;
    end
    if (!halted_now(c) && n_ctx > 2 * int'(ctx_cfg[c].mshr_cap)) begin
      fail($sformatf(
           "context %0d has %0d reads out, over twice its MSHR cap %0d",
           c,
           n_ctx,
           ctx_cfg[c].mshr_cap
           ));
    end
    if (n_be > 2 * int'(glb.be_mshr_max)) begin
      fail($sformatf(
           "best-effort contexts have %0d reads out, over twice the cap %0d", n_be, glb.be_mshr_max
           ));
    end
  endfunction

  function automatic bit plane_of(longint unsigned addr, int ctx, output int index, output int row);
    foreach (planes[p]) begin
      if (planes[p].ctx == ctx && addr >= planes[p].base
          && addr < planes[p].base + longint'(planes[p].pitch) * planes[p].height) begin
        index = p;
        row   = int'((addr - planes[p].base) / planes[p].pitch);
        return 1;
      end
    end
    return 0;
  endfunction

  // Read IDs as the read master gives them: a real-time context takes the
  // least loaded of its reserved ID and its share of the lendable ones, and
  // responses on one ID return in order. A negative ID leaves reads free.
  int     id_share;
  bit     id_by_age;
  longint id_last_issue[int];

  function automatic int pick_id(int c);
    int best = -1;
    int best_load = 0;
    if (id_share == 0) return -1;
    for (int k = 0; k <= id_share; k++) begin
      int id = (k == 0) ? c : NUM_CTX + ((c * id_share + k - 1) % NUM_CTX);
      int load = 0;
      foreach (mem_q[m]) if (mem_q[m].id == id) load++;
      if (id_by_age) load = id_last_issue.exists(id) ? int'(id_last_issue[id] - cycle + 100000) : 0;
      if (best < 0 || load < best_load) begin
        best = id;
        best_load = load;
      end
    end
    id_last_issue[best] = cycle;
    return best;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      rd_req_ready <= ($urandom_range(99) < req_rate);
      if (rd_req_valid && rd_req_ready) begin
        mem_req_t r;
        int       p;
        int       row;
        int       col;
        reads++;
        reads_ctx[rd_req.ctx]++;
        if (rd_req.len != 0) fail("read with a length other than one beat");
        if (rd_req.addr[4:0] != 0) fail("read not aligned to a beat");
        if (tag_out[256*rd_req.ctx+rd_req.tag]) begin
          fail($sformatf(
               "read tag %0d of context %0d sent twice while outstanding", rd_req.tag, rd_req.ctx));
        end
        if (rd_req.rt == ctx_cfg[rd_req.ctx].be_class)
          fail("read class does not match its context");
        if (!plane_of(rd_req.addr, int'(rd_req.ctx), p, row)) begin
          fail($sformatf(
               "read of %h by context %0d outside its planes, past a last row or before a base",
               rd_req.addr,
               rd_req.ctx
               ));
        end else begin
          col = int'((rd_req.addr - planes[p].base) % planes[p].pitch);
          if (row >= planes[p].height) begin
            fail($sformatf(
                 "read of row %0d past the last row %0d of plane %0d", row, planes[p].height - 1, p
                 ));
          end
          if (col >= planes[p].width * planes[p].bytes) begin
            fail($sformatf("read at column byte %0d past the plane width", col));
          end
        end
        if (debug)
          $display("[%0d] req addr %h tag %0d ctx %0d", cycle, rd_req.addr, rd_req.tag, rd_req.ctx);
        tag_out[256*rd_req.ctx+rd_req.tag] = 1'b1;
        check_caps(int'(rd_req.ctx));
        if (halted_now(int'(rd_req.ctx)) && cycle - halt_since[rd_req.ctx] > HALT_DRAIN) begin
          fail($sformatf(
               "read of context %0d %0d cycles after it halted",
               rd_req.ctx,
               cycle - halt_since[rd_req.ctx]
               ));
        end
        if (line_reads.exists(rd_req.addr)) line_reads[rd_req.addr]++;
        else line_reads[rd_req.addr] = 1;
        r.addr = rd_req.addr;
        r.tag  = int'(rd_req.tag);
        r.ctx  = int'(rd_req.ctx);
        r.due  = cycle + longint'($urandom_range(lat_max, lat_min));
        r.id   = pick_id(r.ctx);
        mem_q.push_back(r);
      end

      // answer one due read, chosen at random among those due
      rd_rsp_valid <= 1'b0;
      if (rd_rsp_valid && !rd_rsp_ready) fail("read response not accepted");
      if ($urandom_range(99) < rsp_rate) begin
        int       due_idx[$];
        int       k;
        mem_req_t r;
        bit       id_seen   [int];
        due_idx.delete();
        foreach (mem_q[k]) begin
          bit first_of_id = !id_seen.exists(mem_q[k].id);
          if (mem_q[k].id >= 0) id_seen[mem_q[k].id] = 1'b1;
          if (mem_q[k].due <= cycle && !hold_rsp[mem_q[k].ctx] && first_of_id) due_idx.push_back(k);
        end
        if (due_idx.size() != 0) begin
          k = due_idx[$urandom_range(due_idx.size()-1)];
          r = mem_q[k];
          mem_q.delete(k);
          tag_out[256*r.ctx+r.tag] = 1'b0;
          for (int w = 0; w < 8; w++) begin
            rd_rsp.data[32*w+:32] <= read32(r.addr + 4 * w);
          end
          if (debug) $display("[%0d] rsp addr %h tag %0d ctx %0d", cycle, r.addr, r.tag, r.ctx);
          rd_rsp.tag  <= 8'(r.tag);
          rd_rsp.ctx  <= CTX_W'(r.ctx);
          rd_rsp.resp <= axi_resp_e'(resp_of(r.addr));
          if (resp_of(r.addr) != 2'b00 && !halted_now(r.ctx)) begin
            err_halted[r.ctx] = 1'b1;
            halt_epoch[r.ctx]++;
            halt_since[r.ctx] = cycle;
          end
          rd_rsp.last  <= 1'b1;
          rd_rsp_valid <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // misses in flight at the ports, against the MSHR caps
  // ------------------------------------------------------------------

  // track each read out by context and tag
  typedef struct {
    longint unsigned line;
    int              ctx;
    int              epoch;
    int              bank;
  } miss_read_t;

  miss_read_t miss_reads   [int];
  int         miss_peak_be;
  int         miss_peak_ctx[NUM_CTX];
  int         miss_peak_bank;

  // Both row reads of a line belong to one miss, so a miss is counted once
  // per line. The count is a lower bound of the MSHRs held, because an MSHR
  // is taken before its first read and freed after its last response.
  function automatic longint unsigned line_of(longint unsigned addr, int ctx);
    int p;
    int row;
    if (!plane_of(addr, ctx, p, row)) return addr;
    return planes[p].base + longint'((row / 2) * 2) * planes[p].pitch
        + (addr - planes[p].base) % planes[p].pitch;
  endfunction

  // bank of the tile that holds a read's row, {tx[1:0], ty[1:0]}
  function automatic int bank_of(longint unsigned addr, int ctx);
    int p;
    int row;
    int tx;
    if (!plane_of(addr, ctx, p, row)) return 0;
    tx = int'(((addr - planes[p].base) % planes[p].pitch) / 32);
    return 4 * (tx % 4) + (row / 2) % 4;
  endfunction

  // compare lines with reads out against the caps
  function automatic void check_miss_caps();
    bit lines_ctx[NUM_CTX][longint unsigned];
    bit lines_bank[TC_BANKS][longint unsigned];
    int n_be = 0;
    foreach (miss_reads[k]) begin
      int c = miss_reads[k].ctx;
      if (!halted_now(c) && miss_reads[k].epoch == halt_epoch[c]) begin
        lines_ctx[c][miss_reads[k].line] = 1;
        lines_bank[miss_reads[k].bank][{miss_reads[k].line, 3'(c)}] = 1;
      end
    end
    for (int b = 0; b < TC_BANKS; b++) begin
      if (lines_bank[b].size() > miss_peak_bank) miss_peak_bank = lines_bank[b].size();
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      int n = lines_ctx[c].size();
      if (n > miss_peak_ctx[c]) miss_peak_ctx[c] = n;
      if (ctx_cfg[c].be_class) n_be += n;
      if (n > int'(ctx_cfg[c].mshr_cap)) begin
        fail(
            $sformatf(
            "context %0d has %0d misses in flight, over its MSHR cap %0d", c, n, ctx_cfg[c].mshr_cap
            ));
      end
    end
    if (n_be > miss_peak_be) miss_peak_be = n_be;
    if (n_be > int'(glb.be_mshr_max)) begin
      fail($sformatf(
           "best-effort contexts have %0d misses in flight, over the cap %0d", n_be, glb.be_mshr_max
           ));
    end
  endfunction

  // update the reads out from both ports
  always @(posedge clk) begin
    if (!rst_n) begin
      miss_reads.delete();
    end else begin
      if (rd_rsp_valid && rd_rsp_ready)
        miss_reads.delete(256 * int'(rd_rsp.ctx) + int'(rd_rsp.tag));
      if (rd_req_valid && rd_req_ready) begin
        miss_read_t m;
        m.ctx = int'(rd_req.ctx);
        m.line = line_of(rd_req.addr, m.ctx);
        m.bank = bank_of(rd_req.addr, m.ctx);
        m.epoch = halt_epoch[m.ctx];
        miss_reads[256*m.ctx+int'(rd_req.tag)] = m;
      end
      check_miss_caps();
    end
  end

  // count passes that take misses in a later compare cycle than their first
  bit spread_on = 1'b0;
  int spread_passes = 0;

  always @(posedge clk) begin
    if (rst_n && spread_on && u_dut.u_tags.valid_r && !u_dut.u_tags.g_bank[0].u_bank.fresh_r
        && (u_dut.u_tags.miss_go != '0) && (u_dut.u_tags.done_r != '0)) begin
      spread_passes++;
    end
  end

  // ------------------------------------------------------------------
  // configuration helpers
  // ------------------------------------------------------------------

  task automatic open_ctx(int c, bit be, logic [7:0] ways, int mshr_cap);
    ctx_cfg[c].open = 1'b1;
    ctx_cfg[c].be_class = be;
    ctx_cfg[c].way_mask = ways;
    ctx_cfg[c].mshr_cap = 8'(mshr_cap);
    ctx_cfg[c].out_cap = 8'd32;
  endtask

  // bind a layer in both binding banks and fill its planes with a pattern
  task automatic bind_layer(int eye, int layer, int c, fmt_e fmt, longint unsigned base,
                            longint unsigned cbase, int pitch, int w, int h, int surface, int seed);
    bind_t  b = '0;
    plane_t p;
    b.enable = 1'b1;
    b.fmt = fmt;
    b.base = ADDR_W'(base);
    b.chroma_base = ADDR_W'(cbase);
    b.pitch = PITCH_W'(pitch);
    b.width = LSIZE_W'(w);
    b.height = LSIZE_W'(h);
    b.surface = 8'(surface);
    bind_cfg[eye][0][layer] = b;
    bind_cfg[eye][1][layer] = b;
    p.base = base;
    p.pitch = pitch;
    p.width = w;
    p.height = h;
    p.bytes = (fmt == FMT_YUV420) ? 2 : 4;
    p.ctx = c;
    planes.push_back(p);
    fill_plane(base, pitch, w * p.bytes, h, seed);
    if (fmt == FMT_YUV420) begin
      p.base   = cbase;
      p.width  = (w + 1) / 2;
      p.height = (h + 1) / 2;
      p.bytes  = 4;
      planes.push_back(p);
      fill_plane(cbase, pitch, p.width * 4, p.height, seed + 1);
    end
  endtask

  // memory words of a plane, including the padding up to the pitch
  task automatic fill_plane(longint unsigned base, int pitch, int row_bytes, int h, int seed);
    for (int j = 0; j < h; j++) begin
      for (int x = 0; x < pitch; x += 4) begin
        write32(base + longint'(j) * pitch + x, {8'(seed), 12'(j), 12'(x >> 2)} ^ 32'h5a5a_0000);
      end
    end
  endtask

  // one slot: quad at (x, y), texel footprint centred at (cu, cv) in 1/256 texel,
  // pixel step (dux, dvx) along x and (duy, dvy) along y, channel spread ca
  function automatic pdiv_out_t make_slot(
      int eye, bit be, int c, int layer, int plane, int x, int y, bit first, bit last, longint cu,
      longint cv, longint dux, longint dvx, longint duy, longint dvy, longint ca);
    pdiv_out_t d = '0;
    d.slot.be = be;
    d.slot.eye = 1'(eye);
    d.slot.x = COORD_W'(x);
    d.slot.y = COORD_W'(y);
    d.slot.layer = 2'(layer);
    d.slot.plane = 1'(plane);
    d.slot.mask = 4'hf;
    d.slot.ctx = CTX_W'(c);
    d.slot.first = first;
    d.slot.last = last;
    d.slot.bind_bank = 1'($urandom_range(1));
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        longint u = cu + (p % 2) * dux + (p / 2) * duy + (ch - 1) * ca;
        longint v = cv + (p % 2) * dvx + (p / 2) * dvy + (ch - 1) * ca / 2;
        d.uv[3*p+ch].u = UV_W'(u * STIM_UV_SCALE);
        d.uv[3*p+ch].v = UV_W'(v * STIM_UV_SCALE);
        d.uv[3*p+ch].border = 1'b0;
      end
    end
    return d;
  endfunction

  // wait until every slot has left and every read has been answered
  task automatic drain(string what);
    while (stim.size() != 0 || in_valid || pending_slots() != 0 || mem_q.size() != 0
           || rd_rsp_valid) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    $display("[%0d] %s: drained, %0d slots out, %0d reads, %0d errors", cycle, what, slots_out,
             reads, errors);
  endtask

  // block reset together with the memory model, a slot waiting at the input throughout
  task automatic reset_mid_traffic(pdiv_out_t first);
    int slots_inside = pending_slots();
    int in_memory = mem_q.size();
    hold_in_reset = 1'b1;
    rst_n <= 1'b0;
    stim.delete();
    @(posedge clk);
    in_data  <= first;
    in_valid <= 1'b1;
    repeat (3) @(posedge clk);
    for (int q = 0; q < NUM_STREAMS; q++) expect_q[q].delete();
    mem_q.delete();
    foreach (tag_out[k]) tag_out[k] = 1'b0;
    in_quad = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    hold_in_reset  = 1'b0;
    last_out_cycle = cycle;
    $display("[%0d] reset with %0d slots inside and %0d reads in memory", cycle, slots_inside,
             in_memory);
    @(posedge clk);
    if (expect_q[0].size() != 1) fail("slot offered in the first cycle after reset was not taken");
  endtask

  // rows a set of RGBA8 slots must read, whatever the cache holds
  bit        shared_rows[longint unsigned];
  pdiv_out_t stim_copy  [$];

  task automatic note_rows(pdiv_out_t d, int w, int h, longint unsigned base, int pitch);
    stim_copy.push_back(d);
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      longint i0 = floor_div(longint'(d.uv[s].u) - 512, 1024);
      longint j0 = floor_div(longint'(d.uv[s].v) - 512, 1024);
      for (int k = 0; k < NUM_TAPS; k++) begin
        longint i = i0 + (k % 2);
        longint j = j0 + (k / 2);
        if (i >= 0 && j >= 0 && i < w && j < h) begin
          longint unsigned row0 = base + longint'((j / 2) * 2) * pitch + longint'(i / 8) * 32;
          shared_rows[row0] = 1'b1;
          if ((j / 2) * 2 + 1 < h) shared_rows[row0+pitch] = 1'b1;
        end
      end
    end
  endtask

  task automatic wait_stim(int keep);
    while (stim.size() > keep) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // tests
  // ------------------------------------------------------------------

  // random quads over one layer; the window decides the hit rate
  task automatic random_walk(int n, int eye_mask, int c, int layer, int w, int h, longint scale,
                             int window_w, int window_h);
    for (int k = 0; k < n; k++) begin
      int     eye = (eye_mask == 3) ? int'($urandom_range(1)) : ((eye_mask == 2) ? 1 : 0);
      longint cu = longint'($urandom_range(window_w * 256 - 1)) - 512;
      longint cv = longint'($urandom_range(window_h * 256 - 1)) - 512;
      longint rot = longint'($urandom_range(64)) - 32;
      stim.push_back(make_slot(
                     eye,
                     1'b0,
                     c,
                     layer,
                     0,
                     2 * (k % 500),
                     2 * (k / 500),
                     1'b1,
                     1'b1,
                     cu,
                     cv,
                     scale,
                     rot,
                     -rot,
                     scale,
                     longint'($urandom_range(
                         80))
                     ));
      if (k % 1000 == 999) begin
        wait_stim(200);
        $display("[%0d] %0d slots queued, %0d out, %0d reads", cycle, k + 1, slots_out, reads);
      end
    end
  endtask

  task automatic test_basic();
    bind_layer(0, 0, 1, FMT_RGBA8, 40'h10_0000_0000, 0, 1024, 200, 150, 8'h31, 1);
    bind_cfg[1] = bind_cfg[0];
    $display("[%0d] basic: hot window, unit scale", cycle);
    random_walk(3000, 3, 1, 0, 200, 150, 256, 48, 24);
    drain("hot window");
    measure_hit_rate();
    $display("[%0d] basic: whole layer, 1.5x minification", cycle);
    random_walk(3000, 3, 1, 0, 200, 150, 384, 210, 160);
    drain("whole layer");
    $display("[%0d] basic: reset in mid-traffic", cycle);
    random_walk(800, 3, 1, 0, 200, 150, 384, 210, 160);
    while (slots_out < 6300) @(posedge clk);
    reset_mid_traffic(
        make_slot(0, 1'b0, 1, 0, 0, 0, 100, 1'b1, 1'b1, 20 * 256, 20 * 256, 256, 0, 0, 256, 40));
    random_walk(500, 3, 1, 0, 200, 150, 256, 64, 32);
    drain("after reset");
    $display("[%0d] basic: border samples and fill slots", cycle);
    for (int k = 0; k < 400; k++) begin
      pdiv_out_t d = make_slot(
          k % 2,
          1'b0,
          1,
          0,
          0,
          2 * k,
          0,
          1'b1,
          1'b1,
          longint'($urandom_range(
              60 * 256
          )),
          longint'($urandom_range(
              40 * 256
          )),
          200,
          30,
          -30,
          200,
          40
      );
      for (int s = 0; s < NUM_SAMPLES; s++) d.uv[s].border = ($urandom_range(3) == 0);
      d.slot.fill = (k % 7 == 3);
      d.slot.bg   = (k % 11 == 5);
      stim.push_back(d);
    end
    drain("border and fill");

    // A context being reset still sends fill slots for its layers, and background
    // slots carry context 0. Neither may hold the context busy.
    $display("[%0d] basic: fill and background slots alone", cycle);
    for (int k = 0; k < 300; k++) begin
      pdiv_out_t d = make_slot(k % 2, 1'b0, (k % 3 == 0) ? 0 : 1, 0, 0, 2 * k, 0, 1'b1, 1'b1,
                               20 * 256, 20 * 256, 256, 0, 0, 256, 40);
      d.slot.fill = (k % 3 != 0);
      d.slot.bg   = (k % 3 == 0);
      stim.push_back(d);
    end
    while (stim.size() != 0 || in_valid || pending_slots() != 0) begin
      @(posedge clk);
      if (ctx_busy[0] || ctx_busy[1]) fail("fill or background slots hold a context busy");
    end
    drain("fill and background");
  endtask

  // every slot hits in a warm window: the unit must take and deliver one slot per clock
  task automatic measure_hit_rate();
    longint start;
    int     first_out;
    int     first_reads;
    real    rate;
    in_rate  = 100;
    out_rate = 100;
    for (int k = 0; k < 2000; k++) begin
      longint cu = longint'($urandom_range(40 * 256)) + 256;
      longint cv = longint'($urandom_range(16 * 256)) + 256;
      stim.push_back(make_slot(
                     k % 2,
                     1'b0,
                     1,
                     0,
                     0,
                     2 * (k % 500),
                     2 * (k / 500),
                     1'b1,
                     1'b1,
                     cu,
                     cv,
                     200,
                     20,
                     -20,
                     200,
                     30
                     ));
    end
    start = cycle;
    first_out = slots_out;
    first_reads = reads;
    wait_stim(0);
    drain("hit rate");
    rate = real'(slots_out - first_out) / real'(cycle - start);
    $display("[%0d] hit rate: %0d slots in %0d cycles, %0.3f slots per clock", cycle,
             slots_out - first_out, cycle - start, rate);
    if (reads != first_reads) fail("slots of the warm window missed");
    if (rate < 0.95) fail($sformatf("hit rate %0.3f slots per clock, target one", rate));
    in_rate  = 80;
    out_rate = 85;
  endtask

  task automatic test_straddle();
    longint base = 40'h20_0000_0000;
    int w = 256;
    int h = 64;
    bind_layer(0, 0, 2, FMT_RGB10A2, base, 0, 1024, w, h, 8'h47, 3);
    // the taps of every sample straddle a tile corner: four lines in four banks
    $display("[%0d] straddle: every sample on a tile corner", cycle);
    for (int k = 0; k < 64; k++) begin
      int     tx = 1 + (k % 8) * 3;
      int     ty = 1 + (k / 8) * 3;
      longint cu = longint'(tx * 8) * 256 + 64;
      longint cv = longint'(ty * 2) * 256 + 32;
      stim.push_back(make_slot(0, 1'b0, 2, 0, 0, 2 * k, 0, 1'b1, 1'b1, cu, cv, 0, 0, 0, 0, 0));
    end
    drain("tile corners");
    $display("[%0d] straddle: a 2x2 quad footprint over two lines", cycle);
    for (int k = 0; k < 64; k++) begin
      longint cu = longint'((k % 16) * 8 + 7) * 256 + 128 + 40;
      longint cv = longint'((k / 16) * 2 + 4) * 256 + 128 + 10;
      stim.push_back(make_slot(0, 1'b0, 2, 0, 0, 2 * k, 2, 1'b1, 1'b1, cu, cv, 256, 0, 0, 256, 0));
    end
    drain("quad over two lines");
    // samples 32 texels apart put several lines into one bank
    $display("[%0d] straddle: several lines of one bank in a slot", cycle);
    for (int k = 0; k < 300; k++) begin
      longint cu = longint'($urandom_range(40 * 256));
      longint cv = longint'($urandom_range(20 * 256));
      stim.push_back(
          make_slot(
          0, 1'b0, 2, 0, 0, 2 * k, 4, 1'b1, 1'b1, cu, cv, 32 * 256, 0, 0, 8 * 256, 16 * 256));
    end
    drain("bank conflicts");
    $display("[%0d] straddle: random spread with backpressure", cycle);
    out_rate = 40;
    random_walk(1500, 1, 2, 0, w, h, 4 * 256, 250, 60);
    drain("random spread");
  endtask

  task automatic test_oddheight();
    longint base = 40'h30_0000_0000;
    bind_layer(0, 0, 3, FMT_RGBA8, base, 0, 512, 100, 37, 8'h12, 5);
    bind_layer(1, 1, 3, FMT_RGBA8, base + 40'h10_0000, 0, 256, 13, 1, 8'h13, 6);
    $display("[%0d] oddheight: bottom rows of a 37-row layer", cycle);
    for (int k = 0; k < 1500; k++) begin
      longint cu = longint'($urandom_range(100 * 256));
      longint cv = longint'($urandom_range(8 * 256)) + 31 * 256;
      stim.push_back(
          make_slot(
          0, 1'b0, 3, 0, 0, 2 * (k % 100), 2 * (k / 100), 1'b1, 1'b1, cu, cv, 200, 0, 0, 200, 60));
    end
    drain("odd height");
    $display("[%0d] oddheight: a layer one row tall", cycle);
    for (int k = 0; k < 300; k++) begin
      longint cu = longint'($urandom_range(16 * 256));
      longint cv = longint'($urandom_range(3 * 256));
      stim.push_back(make_slot(1, 1'b0, 3, 1, 0, 2 * k, 0, 1'b1, 1'b1, cu, cv, 256, 0, 0, 128, 30));
    end
    drain("one row");
  endtask

  // lines of context 1 must not serve context 2, halt and clear keep context 2 right
  task automatic test_ctx();
    longint base1 = 40'h40_0000_0000;
    longint base2 = 40'h48_0000_0000;
    int     w = 1024;
    int     h = 512;
    open_ctx(1, 1'b0, 8'b0000_0011, 64);
    open_ctx(2, 1'b0, 8'b0011_0000, 64);
    bind_layer(0, 0, 1, FMT_RGBA8, base1, 0, 4096, w, h, 8'h61, 7);
    bind_layer(1, 0, 2, FMT_RGBA8, base2, 0, 4096, w, h, 8'h62, 8);

    $display("[%0d] ctx: two-way masks at 8x and 32x minification", cycle);
    miss_peak_bank = 0;
    for (int k = 0; k < 1200; k++) begin
      longint scale = (k % 2) ? 32 * 256 : 8 * 256;
      longint cu = longint'($urandom_range((w - 80) * 256));
      longint cv = longint'($urandom_range((h - 80) * 256));
      stim.push_back(make_slot(
                     k % 2,
                     1'b0,
                     1 + k % 2,
                     0,
                     0,
                     2 * k,
                     0,
                     1'b1,
                     1'b1,
                     cu,
                     cv,
                     scale,
                     scale / 8,
                     -scale / 8,
                     scale,
                     scale / 4
                     ));
      if (k % 300 == 299) begin
        wait_stim(50);
        $display("[%0d] %0d slots queued, %0d out, %0d reads", cycle, k + 1, slots_out, reads);
      end
    end
    drain("minified");

    // any bank can take any MSHR, so one bank can hold more than 128 / 16 misses
    $display("[%0d] ctx: most misses in flight in one bank %0d", cycle, miss_peak_bank);
    if (miss_peak_bank <= TC_MSHRS / TC_BANKS) begin
      fail($sformatf("no bank held more than %0d misses at once", TC_MSHRS / TC_BANKS));
    end

    $display("[%0d] ctx: warm a region of context 1", cycle);
    for (int k = 0; k < 400; k++) begin
      longint cu = longint'($urandom_range(64 * 256));
      longint cv = longint'($urandom_range(32 * 256));
      stim.push_back(make_slot(0, 1'b0, 1, 0, 0, 2 * k, 8, 1'b1, 1'b1, cu, cv, 256, 0, 0, 256, 60));
    end
    drain("warm");

    $display("[%0d] ctx: halt context 1 with reads outstanding", cycle);
    lat_min = 300;
    lat_max = 900;
    for (int k = 0; k < 600; k++) begin
      longint cu = longint'($urandom_range((w - 80) * 256));
      longint cv = longint'($urandom_range((h - 80) * 256));
      stim.push_back(make_slot(
                     k % 2,
                     1'b0,
                     1 + k % 2,
                     0,
                     0,
                     2 * k,
                     2,
                     1'b1,
                     1'b1,
                     cu,
                     cv,
                     4 * 256,
                     256,
                     -256,
                     4 * 256,
                     300
                     ));
    end
    wait_stim(300);
    while (reads_ctx[1] == 0 || !ctx_busy[1]) @(posedge clk);
    repeat (50) @(posedge clk);
    halt_context(1);
    $display("[%0d] context 1 halted, %0d reads in memory", cycle, mem_q.size());
    lat_min = 20;
    lat_max = 400;
    wait_stim(0);
    drain("halted");

    $display("[%0d] ctx: clear context 1 and rewrite its surface", cycle);
    clear_context(1);
    fill_plane(base1, 4096, w * 4, h, 77);
    for (int k = 0; k < 800; k++) begin
      longint cu = longint'($urandom_range(64 * 256));
      longint cv = longint'($urandom_range(32 * 256));
      stim.push_back(make_slot(
                     k % 2, 1'b0, 1 + k % 2, 0, 0, 2 * k, 4, 1'b1, 1'b1, cu, cv, 256, 0, 0, 256, 60
                     ));
    end
    drain("after clear");

    // same surface key and address for both contexts: each must fetch its own lines
    $display("[%0d] ctx: one surface bound by both contexts", cycle);
    bind_layer(0, 2, 1, FMT_RGBA8, base1 + 40'h200_0000, 0, 1024, 128, 64, 8'h64, 11);
    bind_layer(1, 2, 2, FMT_RGBA8, base1 + 40'h200_0000, 0, 1024, 128, 64, 8'h64, 11);
    shared_rows.delete();
    for (int k = 0; k < 200; k++) begin
      longint cu = longint'($urandom_range(40 * 256));
      longint cv = longint'($urandom_range(20 * 256));
      stim.push_back(make_slot(0, 1'b0, 1, 2, 0, 2 * k, 10, 1'b1, 1'b1, cu, cv, 256, 0, 0, 256, 0));
      note_rows(stim[$], 128, 64, base1 + 40'h200_0000, 1024);
    end
    drain("shared surface, context 1");
    begin
      int reads_before = reads_ctx[2];
      for (int k = 0; k < 200; k++) begin
        stim.push_back(stim_copy[k]);
        stim[$].slot.eye = 1'b1;
        stim[$].slot.ctx = CTX_W'(2);
      end
      drain("shared surface, context 2");
      $display("[%0d] context 2 read %0d rows of the shared surface, %0d distinct rows needed",
               cycle, reads_ctx[2] - reads_before, shared_rows.size());
      if (reads_ctx[2] - reads_before < shared_rows.size()) begin
        fail("context 2 was served lines that context 1 filled");
      end
    end

    $display("[%0d] ctx: read errors release slots as fill", cycle);
    bind_layer(1, 1, 2, FMT_RGBA8, base2 + 40'h100_0000, 0, 1024, 256, 128, 8'h63, 9);
    add_err_range(base2 + 40'h100_0000 + 64 * 1024, base2 + 40'h100_0000 + 96 * 1024 - 1, 2'b11);
    for (int k = 0; k < 600; k++) begin
      longint cu = longint'($urandom_range(200 * 256));
      longint cv = longint'($urandom_range(60 * 256)) + 50 * 256;
      stim.push_back(
          make_slot(
          k % 2, 1'b0, 1 + k % 2, k % 2, 0, 2 * k, 6, 1'b1, 1'b1, cu, cv, 300, 40, -40, 300, 60));
    end
    drain("read errors");
    if (!err_halted[2]) fail("read errors did not halt context 2");
    err_ranges.delete();
    clear_context(2);
  endtask

  // halt from the fault unit
  task automatic halt_context(int c);
    halt_epoch[c]++;
    halt_since[c] = cycle;
    ctx_halted[c] <= 1'b1;
  endtask

  // context reset after its reads drained: clear, wait for idle, release the halt
  task automatic clear_context(int c);
    ctx_clear[c] <= 1'b1;
    @(posedge clk);
    ctx_clear[c] <= 1'b0;
    err_halted[c] = 1'b0;
    repeat (2) @(posedge clk);
    while (ctx_busy[c]) @(posedge clk);
    ctx_halted[c] <= 1'b0;
    @(posedge clk);
    $display("[%0d] context %0d cleared", cycle, c);
  endtask

  task automatic test_yuv();
    longint base = 40'h50_0000_0000;
    longint cbase = 40'h50_0010_0000;
    int     w = 37;
    int     h = 23;
    bind_layer(0, 2, 4, FMT_YUV420, base, cbase, 128, w, h, 8'h71, 9);
    for (int site = 0; site < 4; site++) begin
      glb.yuv.site_x <= site[0];
      glb.yuv.site_y <= site[1];
      @(posedge clk);
      $display("[%0d] yuv: siting x %0d y %0d, right and bottom edges", cycle, site[0], site[1]);
      for (int k = 0; k < 400; k++) begin
        longint cu;
        longint cv;
        if (k % 4 == 0) begin
          cu = longint'(w) * 256 - longint'($urandom_range(3 * 256));
          cv = longint'($urandom_range(h * 256));
        end else if (k % 4 == 1) begin
          cu = longint'($urandom_range(w * 256));
          cv = longint'(h) * 256 - longint'($urandom_range(3 * 256));
        end else if (k % 4 == 2) begin
          cu = longint'($urandom_range(w * 256 + 512)) - 256;
          cv = longint'($urandom_range(h * 256 + 512)) - 256;
        end else begin
          cu = longint'($urandom_range(w * 256));
          cv = longint'($urandom_range(h * 256));
        end
        stim.push_back(make_slot(
                       0, 1'b0, 4, 2, 0, 2 * k, 0, 1'b1, 1'b0, cu, cv, 150, 20, -20, 150, 40));
        stim.push_back(make_slot(
                       0, 1'b0, 4, 2, 1, 2 * k, 0, 1'b0, 1'b1, cu, cv, 150, 20, -20, 150, 40));
      end
      drain("yuv siting");
    end
  endtask

  // set of a tile as the specification states it
  function automatic int spec_set(int tx, int ty, int key, int plane);
    int set = (tx >> 2) & 15;
    set ^= (((ty >> 2) & 3) << 2) | ((ty >> 4) & 3);
    set ^= (tx >> 6) & 7;
    set ^= (ty >> 6) & 15;
    set ^= (ty >> 10) & 1;
    set ^= (key & 15) ^ ((key >> 4) & 15) ^ plane;
    return set;
  endfunction

  // find three tiles of bank 0 in one set, the first at tile (0, 0)
  task automatic same_set_tiles(int tiles_w, int tiles_h, int key, output int tx[3],
                                output int ty[3]);
    int found = 0;
    for (int y = 0; y < tiles_h && found < 3; y += 4) begin
      for (int x = 0; x < tiles_w && found < 3; x += 4) begin
        if (spec_set(x, y, key, 0) == spec_set(0, 0, key, 0)) begin
          tx[found] = x;
          ty[found] = y;
          found++;
        end
      end
    end
    if (found != 3) fail("no three tiles of one set in the layer");
    $display("[%0d] tiles (%0d, %0d), (%0d, %0d) and (%0d, %0d) share bank 0 and set %0d", cycle,
             tx[0], ty[0], tx[1], ty[1], tx[2], ty[2], spec_set(0, 0, key, 0));
  endtask

  // Eye 0 pins both ways of one set with lines still filling, then an eye 1
  // quad hits on its first slot and needs a third line of that set on its
  // second. The eye 1 quad must not start before the eye 0 quads drain.
  task automatic test_twoeye();
    longint base = 40'h60_0000_0000;
    int     pitch = 1024;
    int     tx[3];
    int     ty[3];
    open_ctx(5, 1'b0, 8'b1100_0000, 64);
    bind_layer(0, 3, 5, FMT_RGBA8, base, 0, pitch, 96, 80, 8'h35, 12);
    bind_layer(1, 3, 5, FMT_RGBA8, base, 0, pitch, 96, 80, 8'h35, 12);
    for (int round = 0; round < 8; round++) begin
      same_set_tiles(12, 40, int'(bind_cfg[0][0][3].surface), tx, ty);
      $display("[%0d] twoeye: round %0d, warm line of the eye 1 quad", cycle, round);
      lat_min = 20;
      lat_max = 40;
      stim.push_back(
          make_slot(
          1, 1'b0, 5, 3, 0, 0, 4 * round, 1'b1, 1'b1, 44 * 256, 11 * 256 + 64, 0, 0, 0, 0, 0));
      drain("warm");
      // three tiles of one bank and set
      lat_min = 300;
      lat_max = 400;
      for (int k = 0; k < 4; k++) begin
        pdiv_out_t d = make_slot(
            0,
            1'b0,
            5,
            3,
            0,
            2 * k,
            4 * round,
            1'b1,
            1'b1,
            longint'(tx[0] * 8 + 2) * 256,
            longint'(ty[0] * 2) * 256 + 160 + 8 * round,
            0,
            0,
            0,
            0,
            0
        );
        for (int smp = 6; smp < NUM_SAMPLES; smp++) begin
          d.uv[smp].u = UV_W'(((tx[1] * 8 + 2) * 256) * STIM_UV_SCALE);
          d.uv[smp].v = UV_W'(((ty[1] * 2) * 256 + 160 + 8 * round) * STIM_UV_SCALE);
        end
        stim.push_back(d);
      end
      stim.push_back(
          make_slot(
          1, 1'b0, 5, 3, 0, 0, 4 * round + 2, 1'b1, 1'b0, 44 * 256, 11 * 256 + 64, 0, 0, 0, 0, 0));
      stim.push_back(make_slot(
                     1,
                     1'b0,
                     5,
                     3,
                     0,
                     0,
                     4 * round + 2,
                     1'b0,
                     1'b1,
                     longint'(tx[2] * 8 + 2) * 256,
                     longint'(ty[2] * 2) * 256 + 160,
                     0,
                     0,
                     0,
                     0,
                     0
                     ));
      drain("pinned set");
      // lines of this round must miss again in the next one
      bind_cfg[0][0][3].surface = 8'(8'h35 + 16 * (round + 1));
      bind_cfg[0][1][3].surface = bind_cfg[0][0][3].surface;
      bind_cfg[1][0][3].surface = bind_cfg[0][0][3].surface;
      bind_cfg[1][1][3].surface = bind_cfg[0][0][3].surface;
    end
  endtask

  // display slots of one eye mixed at quad boundaries with two best-effort contexts
  task automatic test_be();
    longint base = 40'h70_0000_0000;
    plane_t p;
    open_ctx(1, 1'b0, 8'hff, 32);
    open_ctx(6, 1'b1, 8'b0000_1111, 3);
    open_ctx(7, 1'b1, 8'b1111_0000, 5);
    glb.be_mshr_max = 8'd6;
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 2048, 400, 200, 8'h21, 13);
    bind_layer(0, 1, 6, FMT_RGB10A2, base + 40'h10_0000, 0, 1024, 200, 100, 8'h22, 14);
    bind_layer(1, 0, 7, FMT_RGBA8, base + 40'h20_0000, 0, 1024, 256, 100, 8'h23, 15);
    p = planes[0];
    p.ctx = 6;
    planes.push_back(p);
    toggle_rd_ok = 1'b1;
    lat_min = 20;
    lat_max = 150;
    for (int k = 0; k < 1500; k++) begin
      int     kind = int'($urandom_range(7));
      longint cu = longint'($urandom_range(180 * 256));
      longint cv = longint'($urandom_range(90 * 256));
      if (kind < 6) begin
        stim.push_back(make_slot(
                       0,
                       1'b0,
                       1,
                       0,
                       0,
                       2 * (k % 500),
                       2 * (k / 500),
                       1'b1,
                       1'b1,
                       cu,
                       cv,
                       300,
                       30,
                       -30,
                       300,
                       50
                       ));
      end else if (kind == 6) begin
        stim.push_back(
            make_slot(
            0, 1'b1, 6, 0, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b0, cu, cv, 512, 0, 0, 512, 0));
        stim.push_back(
            make_slot(
            0, 1'b1, 6, 1, 0, 2 * (k % 500), 2 * (k / 500), 1'b0, 1'b1, cu, cv, 512, 0, 0, 512, 0));
        stim[$].slot.bind_bank = stim[$-1].slot.bind_bank;
      end else begin
        stim.push_back(
            make_slot(
            1, 1'b1, 7, 0, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b1, cu, cv, 400, 0, 0, 400, 20
            ));
      end
      if (k % 250 == 249) begin
        wait_stim(100);
        $display("[%0d] %0d quads queued, %0d slots out, %0d reads", cycle, k + 1, slots_out,
                 reads);
      end
    end
    drain("best effort");
    toggle_rd_ok = 1'b0;
    $display("[%0d] reads per context: 1 %0d, 6 %0d, 7 %0d", cycle, reads_ctx[1], reads_ctx[6],
             reads_ctx[7]);
    if (reads_ctx[6] == 0 || reads_ctx[7] == 0) fail("a best-effort context read nothing");
  endtask

  // one slot whose every tap lies in tile (tx, ty) of a 32-bit layer
  function automatic pdiv_out_t line_slot(int eye, int c, int layer, int x, int tx, int ty);
    return make_slot(
        eye,
        1'b0,
        c,
        layer,
        0,
        x,
        0,
        1'b1,
        1'b1,
        longint'(tx * 8 + 2) * 256 + 100,
        longint'(ty * 2) * 256 + 160,
        0,
        0,
        0,
        0,
        40
    );
  endfunction

  // every line of the phase was read exactly once per row
  task automatic check_single_reads(string what, int expected_rows);
    int rows = 0;
    foreach (line_reads[a]) begin
      rows++;
      if (line_reads[a] != 1) begin
        fail($sformatf("%s: row at %h read %0d times", what, a, line_reads[a]));
      end
    end
    $display("[%0d] %s: %0d rows read, %0d expected", cycle, what, rows, expected_rows);
    if (rows != expected_rows)
      fail($sformatf("%s: %0d rows read, expected %0d", what, rows, expected_rows));
    line_reads.delete();
  endtask

  // cases from the cache protocol models, in the order they are listed there
  task automatic test_protocol();
    longint base = 40'h80_0000_0000;
    int     pitch = 2048;
    open_ctx(3, 1'b0, 8'b0000_0011, 32);
    bind_layer(0, 1, 3, FMT_RGBA8, base, 0, pitch, 512, 256, 8'h55, 16);
    in_rate = 100;

    // back-to-back miss: two consecutive slots need the same absent line
    $display("[%0d] protocol: back-to-back miss", cycle);
    line_reads.delete();
    for (int k = 0; k < 100; k++) begin
      stim.push_back(line_slot(0, 3, 1, 2 * k, k % 60, 10 + k / 60));
      stim.push_back(line_slot(0, 3, 1, 2 * k + 1, k % 60, 10 + k / 60));
    end
    drain("back-to-back miss");
    check_single_reads("back-to-back miss", 200);

    // fill during the tag read or the compare: a second slot follows the
    // first by about the fixed fill latency, at every offset around it
    $display("[%0d] protocol: fill during the tag read and the compare", cycle);
    lat_min  = 30;
    lat_max  = 30;
    rsp_rate = 100;
    req_rate = 100;
    for (int k = 0; k < 60; k++) begin
      stim.push_back(line_slot(0, 3, 1, 0, k, 40));
      repeat (24 + k % 20) @(posedge clk);
      stim.push_back(line_slot(0, 3, 1, 2, k, 40));
      drain("fill race");
    end
    check_single_reads("fill during the tag read and the compare", 120);
    lat_min  = 20;
    lat_max  = 400;
    rsp_rate = 90;
    req_rate = 80;

    // halt during the compare: halts at every offset after a burst of misses
    $display("[%0d] protocol: halt during the compare", cycle);
    for (int k = 0; k < 24; k++) begin
      for (int n = 0; n < 12; n++) stim.push_back(line_slot(0, 3, 1, 2 * n, 4 * n + k % 4, 60 + k));
      repeat (4 + k) @(posedge clk);
      halt_context(3);
      drain("halt race");
      clear_context(3);
    end
    in_rate = 80;
  endtask

  // One queue holds complete quads whose lines pin both ways of a set while
  // they fill. Another queue then gets a quad that hits on its first slot and
  // needs a third line of that set on its second, so it must wait for the
  // complete quads. Rounds alternate the pinning eye, and odd rounds put the
  // waiting quad in the best-effort queue.
  task automatic test_quadlock();
    longint base = 40'hA0_0000_0000;
    int     pitch = 1024;
    plane_t p;
    open_ctx(5, 1'b0, 8'b1100_0000, 64);
    open_ctx(6, 1'b1, 8'b1100_0000, 64);
    bind_layer(0, 3, 5, FMT_RGBA8, base, 0, pitch, 96, 80, 8'h45, 17);
    bind_layer(1, 3, 5, FMT_RGBA8, base, 0, pitch, 96, 80, 8'h45, 17);
    p = planes[$];
    p.ctx = 6;
    planes.push_back(p);

    for (int round = 0; round < 8; round++) begin
      int pin_eye = (round % 4 < 2) ? 1 : 0;
      int wait_eye = 1 - pin_eye;
      bit wait_be = (round % 2 == 1);
      int wait_ctx = wait_be ? 6 : 5;
      string queue_name = wait_be ? "best-effort" : $sformatf("eye %0d", wait_eye);
      int tx[3];
      int ty[3];

      $display("[%0d] quadlock: round %0d, eye %0d pins, %s quad waits", cycle, round, pin_eye,
               queue_name);

      // warm the line of the first slot of the waiting quad
      lat_min = 20;
      lat_max = 40;
      stim.push_back(make_slot(
                     wait_eye,
                     wait_be,
                     wait_ctx,
                     3,
                     0,
                     0,
                     4 * round,
                     1'b1,
                     1'b1,
                     44 * 256,
                     11 * 256 + 64,
                     0,
                     0,
                     0,
                     0,
                     0
                     ));
      drain("warm");

      // pin two tiles of one set while they fill
      same_set_tiles(12, 40, int'(bind_cfg[0][0][3].surface), tx, ty);
      lat_min = 300;
      lat_max = 400;
      for (int k = 0; k < 4; k++) begin
        pdiv_out_t d = make_slot(
            pin_eye,
            1'b0,
            5,
            3,
            0,
            2 * k,
            4 * round,
            1'b1,
            1'b1,
            longint'(tx[0] * 8 + 2) * 256,
            longint'(ty[0] * 2) * 256 + 160 + 8 * round,
            0,
            0,
            0,
            0,
            0
        );
        for (int smp = 6; smp < NUM_SAMPLES; smp++) begin
          d.uv[smp].u = UV_W'(((tx[1] * 8 + 2) * 256) * STIM_UV_SCALE);
          d.uv[smp].v = UV_W'(((ty[1] * 2) * 256 + 160 + 8 * round) * STIM_UV_SCALE);
        end
        stim.push_back(d);
      end

      // queue a hit, then a third tile of the same set
      stim.push_back(make_slot(
                     wait_eye,
                     wait_be,
                     wait_ctx,
                     3,
                     0,
                     0,
                     4 * round + 2,
                     1'b1,
                     1'b0,
                     44 * 256,
                     11 * 256 + 64,
                     0,
                     0,
                     0,
                     0,
                     0
                     ));
      stim.push_back(make_slot(
                     wait_eye,
                     wait_be,
                     wait_ctx,
                     3,
                     0,
                     0,
                     4 * round + 2,
                     1'b0,
                     1'b1,
                     longint'(tx[2] * 8 + 2) * 256,
                     longint'(ty[2] * 2) * 256 + 160,
                     0,
                     0,
                     0,
                     0,
                     0
                     ));
      stim[$].slot.bind_bank = stim[$-1].slot.bind_bank;
      drain("pinned set");

      // move to a new surface key so the next round misses again
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        for (int bank = 0; bank < 2; bank++) begin
          bind_cfg[eye][bank][3].surface = 8'(8'h45 + 16 * (round + 1));
        end
      end
      @(posedge clk);
    end
  endtask

  // Three best-effort contexts whose own caps add up to twice the shared
  // cap, all missing on every slot while reads stay out for hundreds of
  // cycles, so the shared cap is the one that holds them back.
  task automatic test_becap();
    int caps[3] = '{8, 8, 8};
    int ctxs[3] = '{4, 5, 6};
    int eyes[3] = '{0, 1, 0};
    int layers[3] = '{2, 2, 3};
    longint base = 40'h90_0000_0000;
    int w = 512;
    int h = 256;
    open_ctx(4, 1'b1, 8'b0000_1111, caps[0]);
    open_ctx(5, 1'b1, 8'b0011_1100, caps[1]);
    open_ctx(6, 1'b1, 8'b1111_0000, caps[2]);
    glb.be_mshr_max = 8'd12;
    for (int i = 0; i < 3; i++) begin
      bind_layer(eyes[i], layers[i], ctxs[i], FMT_RGBA8, base + 40'h10_0000 * i, 0, 2048, w, h,
                 8'h90 + i, 20 + i);
    end
    @(posedge clk);

    // run at the shared cap, then with it above the sum of the own caps
    for (int phase = 0; phase < 2; phase++) begin
      $display("[%0d] becap: shared cap %0d, own caps %0d %0d %0d", cycle, glb.be_mshr_max,
               caps[0], caps[1], caps[2]);
      miss_peak_be = 0;
      for (int c = 0; c < NUM_CTX; c++) miss_peak_ctx[c] = 0;
      in_rate  = 100;
      lat_min  = 200;
      lat_max  = 300;
      rsp_rate = 100;
      req_rate = 100;
      for (int k = 0; k < 240; k++) begin
        int     i = k % 3;
        longint cu = longint'($urandom_range((w - 40) * 256));
        longint cv = longint'($urandom_range((h - 40) * 256));
        stim.push_back(make_slot(
                       eyes[i],
                       1'b1,
                       ctxs[i],
                       layers[i],
                       0,
                       2 * (k / 3),
                       2 * phase,
                       1'b1,
                       1'b1,
                       cu,
                       cv,
                       8 * 256,
                       256,
                       -256,
                       8 * 256,
                       2 * 256
                       ));
        if (k % 60 == 59) begin
          wait_stim(20);
          $display("[%0d] %0d slots queued, %0d out, %0d reads, peak %0d best-effort misses",
                   cycle, k + 1, slots_out, reads, miss_peak_be);
        end
      end
      drain("best-effort misses");
      $display("[%0d] becap: peak %0d best-effort misses, per context %0d %0d %0d", cycle,
               miss_peak_be, miss_peak_ctx[4], miss_peak_ctx[5], miss_peak_ctx[6]);
      if (phase == 0 && miss_peak_be < int'(glb.be_mshr_max)) begin
        fail($sformatf(
             "best-effort misses peaked at %0d, the cap %0d was never reached",
             miss_peak_be,
             glb.be_mshr_max
             ));
      end
      if (phase == 1 && miss_peak_be < caps[0] + caps[1] + caps[2] - 4) begin
        fail($sformatf(
             "best-effort misses peaked at %0d with the shared cap out of the way", miss_peak_be));
      end
      glb.be_mshr_max = 8'd64;
      @(posedge clk);
    end
    in_rate  = 80;
    lat_min  = 20;
    lat_max  = 400;
    rsp_rate = 90;
    req_rate = 80;
  endtask

  // hit slots of the two eyes (context 1) and of best-effort context 6
  function automatic pdiv_out_t hit_slot(int kind, int k);
    longint cu = longint'($urandom_range(40 * 256)) + 256;
    longint cv = longint'($urandom_range(16 * 256)) + 256;
    if (kind < 2) begin
      return make_slot(kind, 1'b0, 1, 0, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b1, cu, cv, 200,
                       20, -20, 200, 30);
    end
    return make_slot(0, 1'b1, 6, 1, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b1, cu, cv, 200, 20,
                     -20, 200, 30);
  endfunction

  // run a slot list at full rate and return the rates of eye 0, eye 1 and
  // context 6, in slots per clock not taken by a slot of the other context
  task automatic run_rates(pdiv_out_t list[$], int other, string what, output real rate[3],
                           input longint limit = 0);
    longint start;
    int     start_out[3];
    int     other_out[3];
    int     blocked_in;
    int     streams[3] = '{0, 1, NUM_EYES + 6};
    foreach (streams[i]) begin
      start_out[i] = out_stream[streams[i]];
      other_out[i] = 0;
    end
    blocked_in = 0;
    foreach (list[k]) begin
      if (list[k].slot.ctx == CTX_W'(other)) begin
        blocked_in++;
        foreach (streams[i]) begin
          if (stream_of(list[k].slot) == streams[i]) other_out[i]++;
        end
      end
    end
    start = cycle;
    foreach (list[k]) stim.push_back(list[k]);
    while ((stim.size() != 0 || in_valid || expect_q[0].size() != 0 || expect_q[1].size() != 0
            || expect_q[NUM_EYES+6].size() != 0) && (limit == 0 || cycle - start < limit)) begin
      @(posedge clk);
    end
    foreach (streams[i]) begin
      rate[i] = real'(out_stream[streams[i]] - start_out[i] - other_out[i])
          / real'(cycle - start - blocked_in);
    end
    $display("[%0d] %s: %0d cycles, %0d slots of context %0d taken, eye 0 %0.4f, eye 1 %0.4f, context 6 %0.4f slots per clock",
             cycle, what, cycle - start, blocked_in, other, rate[0], rate[1], rate[2]);
  endtask

  // A best-effort context (7) whose reads are held, with its read permission
  // low and its MSHR cap reached, takes slots beside both eyes and another
  // best-effort context (6) at full rate. Its passes must wait in its retry
  // buffer without slowing the others.
  localparam real RETRY_RATE_TOLERANCE = 0.02;

  task automatic test_retry();
    longint    base = 40'hB0_0000_0000;
    pdiv_out_t list      [$];
    pdiv_out_t mixed     [$];
    real       free_rate [3];
    real       held_rate [3];
    int        blocked_slots;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    open_ctx(7, 1'b1, 8'b1100_0000, 4);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h31, 31);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_cfg[1][1][0] = bind_cfg[0][1][0];
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h32, 32);
    bind_layer(1, 1, 7, FMT_RGBA8, base + 40'h20_0000, 0, 2048, 400, 300, 8'h33, 33);
    in_rate  = 100;
    out_rate = 100;

    // build one list of hits, a third for each stream
    for (int k = 0; k < 3000; k++) list.push_back(hit_slot(k % 3, k));

    $display("[%0d] retry: warm the windows", cycle);
    foreach (list[k]) stim.push_back(list[k]);
    drain("warm");
    $display("[%0d] retry: the list without context 7", cycle);
    run_rates(list, 7, "free", free_rate);

    // take context 7 to its MSHR cap with its reads held, then drop its permission
    $display("[%0d] retry: hold the reads of context 7 until its MSHR cap is reached", cycle);
    hold_rsp[7] = 1'b1;
    blocked_slots = 0;
    for (int k = 0; k < 8; k++) begin
      stim.push_back(make_slot(1, 1'b1, 7, 1, 0, 2 * k, 0, 1'b1, 1'b1,
                               longint'(k * 40 + 10) * 256, 20 * 256, 512, 0, 0, 512, 0));
      blocked_slots++;
    end
    while (miss_peak_ctx[7] < 4) @(posedge clk);
    repeat (50) @(posedge clk);
    ctx_rd_ok[7] <= 1'b0;
    @(posedge clk);

    // mix 40 more slots of context 7 into the same list, half of them on
    // the lines of its first slot, which would hit
    for (int k = 0; k < list.size(); k++) begin
      mixed.push_back(list[k]);
      if (k % 75 == 40) begin
        if ((k / 75) % 2 == 0) begin
          mixed.push_back(make_slot(1, 1'b1, 7, 1, 0, 2 * (k % 500), 2, 1'b1, 1'b1, 10 * 256,
                                    20 * 256, 512, 0, 0, 512, 0));
        end else begin
          mixed.push_back(make_slot(1, 1'b1, 7, 1, 0, 2 * (k % 500), 2, 1'b1, 1'b1,
                                    longint'((k / 75) * 9 + 10) * 256, 80 * 256, 512, 0, 0, 512,
                                    0));
        end
        blocked_slots++;
      end
    end
    run_rates(mixed, 7, "context 7 blocked", held_rate);
    if (expect_q[NUM_EYES+7].size() != blocked_slots) begin
      fail($sformatf("%0d slots of context 7 inside, expected all %0d", expect_q[NUM_EYES+7].size(),
                     blocked_slots));
    end

    // hold each rate to within the tolerance of the free run
    for (int i = 0; i < 3; i++) begin
      if (held_rate[i] < free_rate[i] * (1.0 - RETRY_RATE_TOLERANCE)) begin
        fail($sformatf("stream %0d rate %0.4f with context 7 blocked, %0.4f without", i,
                       held_rate[i], free_rate[i]));
      end
    end

    // release context 7 and check its slots
    $display("[%0d] retry: release context 7", cycle);
    hold_rsp[7] = 1'b0;
    ctx_rd_ok[7] <= 1'b1;
    drain("released");
    in_rate  = 80;
    out_rate = 85;
  endtask

  // As tcache_retry, but context 7 parks more passes than its retry buffer
  // holds. A pass that finds its buffer nearly full waits in front of the
  // compare stage, so it must not hold the eyes behind it.
  localparam int RETRY_PASSES = 64;

  task automatic test_retry_full();
    longint    base = 40'hB8_0000_0000;
    pdiv_out_t list      [$];
    pdiv_out_t mixed     [$];
    real       free_rate [3];
    real       held_rate [3];
    longint    free_cycles;
    longint    start;
    int        blocked_slots;
    int        parked_peak;
    int        held_cycles;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    open_ctx(7, 1'b1, 8'b1100_0000, 4);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h34, 34);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_cfg[1][1][0] = bind_cfg[0][1][0];
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h35, 35);
    bind_layer(1, 1, 7, FMT_RGBA8, base + 40'h20_0000, 0, 2048, 400, 300, 8'h36, 36);
    in_rate  = 100;
    out_rate = 100;

    // build one list of hits, a third for each stream
    for (int k = 0; k < 3000; k++) list.push_back(hit_slot(k % 3, k));

    $display("[%0d] retry_full: warm the windows", cycle);
    foreach (list[k]) stim.push_back(list[k]);
    drain("warm");
    $display("[%0d] retry_full: the list without context 7", cycle);
    start = cycle;
    run_rates(list, 7, "free", free_rate);
    free_cycles = cycle - start;

    // take context 7 to its MSHR cap with its reads held, then drop its permission
    $display("[%0d] retry_full: hold the reads of context 7 until its MSHR cap is reached", cycle);
    hold_rsp[7] = 1'b1;
    blocked_slots = 0;
    for (int k = 0; k < 8; k++) begin
      stim.push_back(make_slot(1, 1'b1, 7, 1, 0, 2 * k, 0, 1'b1, 1'b1,
                               longint'(k * 40 + 10) * 256, 20 * 256, 512, 0, 0, 512, 0));
      blocked_slots++;
    end
    while (miss_peak_ctx[7] < 4) @(posedge clk);
    repeat (50) @(posedge clk);
    ctx_rd_ok[7] <= 1'b0;
    @(posedge clk);

    // mix 120 more slots of context 7 into the list, twice what its buffer holds
    for (int k = 0; k < list.size(); k++) begin
      mixed.push_back(list[k]);
      if (k % 25 == 10) begin
        mixed.push_back(make_slot(1, 1'b1, 7, 1, 0, 2 * (k % 500), 2, 1'b1, 1'b1,
                                  longint'((k / 25) % 9 * 40 + 10) * 256, 60 * 256, 512, 0, 0,
                                  512, 0));
        blocked_slots++;
      end
    end

    // Release context 7 after four times the free run at the latest, so a
    // held lookup shows as a lower rate rather than a hang.
    parked_peak = 0;
    fork
      begin
        run_rates(mixed, 7, "context 7 parked", held_rate, 4 * free_cycles);
      end
      begin
        held_cycles = 0;
        while (stim.size() != 0 || expect_q[0].size() != 0 || expect_q[1].size() != 0) begin
          @(posedge clk);
          if (int'(u_dut.retry_count_r[7]) > parked_peak) parked_peak = int'(u_dut.retry_count_r[7]);
          if (u_dut.retry_full) held_cycles++;
        end
      end
    join_any
    $display("[%0d] retry_full: retry buffer of context 7 peaked at %0d of %0d passes, lookup held in %0d cycles",
             cycle, parked_peak, RETRY_PASSES, held_cycles);
    if (parked_peak < RETRY_PASSES - 2) begin
      fail($sformatf("the retry buffer held at most %0d passes, so the case is void", parked_peak));
    end
    for (int i = 0; i < 2; i++) begin
      $display("[%0d] retry_full: eye %0d at %0.4f of its free rate (bound %0.2f)", cycle, i,
               held_rate[i] / free_rate[i], 1.0 - RETRY_RATE_TOLERANCE);
      if (held_rate[i] < free_rate[i] * (1.0 - RETRY_RATE_TOLERANCE)) begin
        target_miss("rate", $sformatf(
                    "eye %0d rate %0.4f with the retry buffer of context 7 full, %0.4f without",
                    i, held_rate[i], free_rate[i]));
      end
    end

    // release context 7, whose slots must leave in order
    $display("[%0d] retry_full: release context 7", cycle);
    hold_rsp[7] = 1'b0;
    ctx_rd_ok[7] <= 1'b1;
    disable fork;
    drain("released");
    if (out_stream[NUM_EYES+7] != blocked_slots) begin
      fail($sformatf("%0d slots of context 7 out, expected %0d", out_stream[NUM_EYES+7],
                     blocked_slots));
    end
    in_rate  = 80;
    out_rate = 85;
  endtask

  // Context 2 owns a second layer of eye 0, and its reads are held by the
  // read master (limited). Below the lead floor its quads must leave as fill
  // and the eyes keep their rate. Above it they wait.
  task automatic test_leadfill();
    longint    base = 40'hC0_0000_0000;
    pdiv_out_t list      [$];
    pdiv_out_t mixed     [$];
    real       free_rate [3];
    real       low_rate  [3];
    int        limited_slots;
    int        released_before;
    int        eye0_before;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(2, 1'b0, 8'b1111_0000, 8);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h41, 41);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_cfg[1][1][0] = bind_cfg[0][1][0];
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h42, 42);
    bind_layer(0, 2, 2, FMT_RGBA8, base + 40'h20_0000, 0, 2048, 400, 300, 8'h43, 43);
    in_rate  = 100;
    out_rate = 100;
    for (int k = 0; k < 3000; k++) list.push_back(hit_slot(k % 3, k));

    $display("[%0d] leadfill: warm the windows", cycle);
    foreach (list[k]) stim.push_back(list[k]);
    drain("warm");
    run_rates(list, 2, "free", free_rate);

    // mix quads of context 2 into eye 0, every one a miss that never fills
    for (int k = 0; k < list.size(); k++) begin
      mixed.push_back(list[k]);
      if (k % 30 == 7) begin
        mixed.push_back(make_slot(0, 1'b0, 2, 2, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b1,
                                  longint'((k / 30) * 3 + 10) * 256, 100 * 256, 512, 0, 0, 512, 0));
      end
    end
    limited_slots = 0;
    foreach (mixed[k]) begin
      if (mixed[k].slot.ctx == CTX_W'(2)) limited_slots++;
    end

    $display("[%0d] leadfill: eye 0 below the lead floor, context 2 limited", cycle);
    hold_rsp[2] = 1'b1;
    ctx_limited[2] <= 1'b1;
    lead_low[0] <= 1'b1;
    @(posedge clk);
    released_before = fills_out;
    run_rates(mixed, 2, "lead low", low_rate);
    if (expect_q[0].size() != 0) fail("eye 0 slots still inside below the lead floor");
    if (fills_out - released_before != limited_slots) begin
      fail($sformatf("%0d slots released as fill, expected the %0d of context 2",
                     fills_out - released_before, limited_slots));
    end
    for (int i = 0; i < 3; i++) begin
      if (low_rate[i] < free_rate[i] * (1.0 - RETRY_RATE_TOLERANCE)) begin
        fail($sformatf("stream %0d rate %0.4f below the lead floor, %0.4f without context 2", i,
                       low_rate[i], free_rate[i]));
      end
    end

    // above the floor the quads of context 2 wait for their lines
    $display("[%0d] leadfill: eye 0 above the lead floor", cycle);
    lead_low[0] <= 1'b0;
    ctx_limited[2] <= 1'b0;
    repeat (2) @(posedge clk);
    for (int k = 0; k < NUM_CTX; k++) lead_fill_ok[k] = 1'b0;
    eye0_before = out_stream[0];
    for (int k = 0; k < 4; k++) begin
      stim.push_back(make_slot(0, 1'b0, 2, 2, 0, 2 * k, 40, 1'b1, 1'b1,
                               longint'(k * 40 + 200) * 256, 200 * 256, 512, 0, 0, 512, 0));
      stim.push_back(hit_slot(0, k));
    end
    repeat (2000) @(posedge clk);
    if (out_stream[0] != eye0_before) begin
      fail($sformatf("%0d eye 0 slots left ahead of a waiting quad above the lead floor",
                     out_stream[0] - eye0_before));
    end
    hold_rsp[2] = 1'b0;
    drain("lines of context 2 released");
    held_compare_phases();
    in_rate  = 80;
    out_rate = 85;
  endtask

  // quads of context 2 on eye 0, each on lines of its own
  function automatic pdiv_out_t held_slot(int k);
    return make_slot(0, 1'b0, 2, 2, 0, 2 * k, 60, 1'b1, 1'b1, longint'(k * 16 + 8) * 256,
                     longint'(250 + 4 * (k % 8)) * 256, 256, 0, 0, 256, 0);
  endfunction

  // Context 2 sits at its MSHR cap of 8 with its reads held, so its next
  // quad waits in the compare stage and the eye 1 quads behind it wait too.
  // With no eye below the lead floor nothing is released. Once eye 1 alone
  // is below it, the held eye 0 quad leaves as fill and eye 1 runs again.
  task automatic held_compare_phases();
    int eye1_before;
    int eye1_sent;
    int fills_before;
    int limited_sent;
    longint waited;
    localparam int HELD_QUADS = 12;
    localparam int HELD_WAIT = 2000;

    // hold context 2 at its cap with no eye low
    $display("[%0d] leadfill: context 2 held at its MSHR cap in the compare stage, no eye low",
             cycle);
    hold_rsp[2] = 1'b1;
    ctx_limited[2] <= 1'b1;
    lead_low <= '0;
    repeat (2) @(posedge clk);
    for (int k = 0; k < NUM_CTX; k++) lead_fill_ok[k] = 1'b0;
    fills_before = fills_out;
    eye1_before = out_stream[1];
    eye1_sent = 0;
    limited_sent = 0;
    for (int k = 0; k < HELD_QUADS; k++) begin
      stim.push_back(held_slot(k));
      limited_sent++;
    end
    for (int k = 0; k < 16; k++) begin
      stim.push_back(hit_slot(1, k));
      eye1_sent++;
    end
    repeat (HELD_WAIT) @(posedge clk);
    $display("[%0d] leadfill: %0d of %0d eye 1 slots out, %0d released, compare stage holds context %0d eye %0d",
             cycle, out_stream[1] - eye1_before, eye1_sent, fills_out - fills_before,
             u_dut.u_tags.pass_r.slot.ctx, u_dut.u_tags.pass_r.slot.eye);
    if (!(u_dut.u_tags.valid_r && u_dut.u_tags.pass_r.slot.ctx == CTX_W'(2))) begin
      fail("no quad of context 2 waits in the compare stage, so the case is void");
    end
    if (out_stream[1] != eye1_before) begin
      fail($sformatf("%0d eye 1 slots passed a held quad of context 2 with no eye low",
                     out_stream[1] - eye1_before));
    end
    if (fills_out != fills_before) begin
      fail($sformatf("%0d slots released with no eye below the lead floor",
                     fills_out - fills_before));
    end

    // eye 1 alone below the floor releases the held eye 0 quad
    $display("[%0d] leadfill: eye 1 below the lead floor, eye 0 not", cycle);
    lead_low <= 2'b10;
    waited = 0;
    while (expect_q[1].size() != 0 && waited < HELD_WAIT) begin
      @(posedge clk);
      waited++;
    end
    for (int k = HELD_QUADS; k < 2 * HELD_QUADS; k++) begin
      stim.push_back(held_slot(k));
      limited_sent++;
      stim.push_back(hit_slot(1, k));
      eye1_sent++;
    end
    while ((stim.size() != 0 || in_valid || expect_q[1].size() != 0) && waited < 2 * HELD_WAIT)
    begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] leadfill: %0d of %0d eye 1 slots out in %0d cycles", cycle,
             out_stream[1] - eye1_before, eye1_sent, waited);
    if (out_stream[1] - eye1_before != eye1_sent) begin
      fail($sformatf("eye 1 below the lead floor still waits behind context 2 (%0d of %0d out)",
                     out_stream[1] - eye1_before, eye1_sent));
    end

    // let the held reads return and count the released quads of context 2
    lead_low <= '0;
    ctx_limited[2] <= 1'b0;
    hold_rsp[2] = 1'b0;
    drain("held compare stage released");
    $display("[%0d] leadfill: %0d of %0d quads of context 2 released", cycle,
             fills_out - fills_before, limited_sent);
    if (fills_out == fills_before) begin
      fail("no quad of context 2 was released from the compare stage");
    end
  endtask

  // wait up to limit cycles for a read of a context past an earlier count
  task automatic wait_first_read(input int ctx, input int count_before, input int limit,
                                 output int waited);
    waited = 0;
    while (reads_ctx[ctx] == count_before && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // A display context whose reads wait on its own bucket takes no miss until
  // its read permission returns, or until the bucket flag has been low for 64
  // cycles. Its quad waits in the compare stage meanwhile. A context held by
  // its cap alone takes its misses with the permission low.
  task automatic test_held_miss();
    longint base = 40'hC0_0000_0000;
    int     reads_before;
    int     slots_before;
    int     waited;
    localparam int HELD_QUADS = 6;
    localparam int HELD_WAIT = 1000;
    localparam int HOLD_CYCLES = 64;

    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(2, 1'b0, 8'b1111_0000, 32);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h41, 41);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_layer(0, 2, 2, FMT_RGBA8, base + 40'h20_0000, 0, 2048, 400, 300, 8'h43, 43);
    in_rate  = 100;
    out_rate = 100;
    for (int k = 0; k < 200; k++) stim.push_back(hit_slot(k % 2, k));
    drain("warm");

    // hold context 2 with its permission low
    $display("[%0d] held_miss: context 2 held by its bucket, read permission low", cycle);
    ctx_limited[2] <= 1'b1;
    ctx_bucket_held[2] <= 1'b1;
    ctx_rd_ok[2] <= 1'b0;
    repeat (4) @(posedge clk);
    reads_before = reads_ctx[2];
    slots_before = slots_out;
    for (int k = 0; k < HELD_QUADS; k++) stim.push_back(held_slot(k));
    repeat (HELD_WAIT) @(posedge clk);
    $display("[%0d] held_miss: %0d reads and %0d MSHRs of context 2, compare stage holds context %0d",
             cycle, reads_ctx[2] - reads_before, u_dut.mshr_count[2],
             u_dut.u_tags.pass_r.slot.ctx);
    if (!(u_dut.u_tags.valid_r && u_dut.u_tags.pass_r.slot.ctx == CTX_W'(2))) begin
      fail("no quad of context 2 waits in the compare stage, so the case is void");
    end
    if (reads_ctx[2] != reads_before || u_dut.mshr_count[2] != 0) begin
      fail($sformatf("held context 2 took misses: %0d reads, %0d MSHRs",
                     reads_ctx[2] - reads_before, u_dut.mshr_count[2]));
    end

    // the permission alone lets the misses go while the flag is high
    $display("[%0d] held_miss: read permission high", cycle);
    ctx_rd_ok[2] <= 1'b1;
    wait_first_read(2, reads_before, HELD_WAIT, waited);
    $display("[%0d] held_miss: first read of context 2 after %0d cycles", cycle, waited);
    if (reads_ctx[2] == reads_before) fail("context 2 took no miss with its read permission high");
    drain("held quads");

    // with the permission low, misses wait until the flag has been low for 64 cycles
    $display("[%0d] held_miss: bucket flag falls with the read permission low", cycle);
    ctx_rd_ok[2] <= 1'b0;
    repeat (4) @(posedge clk);
    reads_before = reads_ctx[2];
    for (int k = HELD_QUADS; k < 2 * HELD_QUADS; k++) stim.push_back(held_slot(k));
    repeat (200) @(posedge clk);
    if (reads_ctx[2] != reads_before) fail("held context 2 took a miss with its permission low");
    ctx_limited[2] <= 1'b0;
    ctx_bucket_held[2] <= 1'b0;
    wait_first_read(2, reads_before, HELD_WAIT, waited);
    $display("[%0d] held_miss: first read of context 2 %0d cycles after the flag fell (hold %0d)",
             cycle, waited, HOLD_CYCLES);
    if (waited < HOLD_CYCLES) begin
      fail($sformatf("context 2 took a miss %0d cycles after its bucket flag fell", waited));
    end
    if (reads_ctx[2] == reads_before) fail("context 2 took no miss once its bucket flag fell");
    ctx_rd_ok[2] <= 1'b1;
    drain("flag low");

    // held by its cap alone, the context takes its misses with the permission low
    $display("[%0d] held_miss: context 2 held by its cap alone, read permission low", cycle);
    ctx_limited[2] <= 1'b1;
    ctx_rd_ok[2] <= 1'b0;
    repeat (4) @(posedge clk);
    reads_before = reads_ctx[2];
    for (int k = 2 * HELD_QUADS; k < 3 * HELD_QUADS; k++) stim.push_back(held_slot(k));
    wait_first_read(2, reads_before, HELD_WAIT, waited);
    $display("[%0d] held_miss: first read of context 2 held by its cap after %0d cycles", cycle,
             waited);
    if (reads_ctx[2] == reads_before) begin
      fail("context 2 held by its cap alone took no miss with its read permission low");
    end
    ctx_limited[2] <= 1'b0;
    ctx_rd_ok[2] <= 1'b1;
    drain("cap held");
    if (slots_out - slots_before < 3 * HELD_QUADS) begin
      fail($sformatf("%0d slots out, expected the %0d quads of context 2", slots_out - slots_before,
                     3 * HELD_QUADS));
    end
  endtask

  // misses of contexts 2 to 5 with reads out
  function automatic int limited_misses();
    bit lines[longint unsigned];
    foreach (miss_reads[k]) begin
      if (miss_reads[k].ctx >= 2 && miss_reads[k].ctx <= 5) lines[miss_reads[k].line] = 1;
    end
    return lines.size();
  endfunction

  // Four limited real-time contexts whose reads never return, each at an
  // MSHR cap of 32, must leave the last 16 MSHRs to an unlimited context.
  localparam int MSHR_RESERVE = 16;

  // Drop the limited flags of contexts 2 to 5 for three cycles in every
  // 300, as the read master does when a bucket lets one read go.
  function automatic void flicker_limited();
    for (int c = 2; c <= 5; c++) begin
      ctx_limited[c] <= ((cycle + 75 * c) % 300) >= 3;
    end
  endfunction

  task automatic test_mshr_reserve();
    longint base = 40'hD0_0000_0000;
    int     peak;
    int     eye1_before;
    int     eye1_sent;
    longint waited;
    int     w = 512;
    int     h = 256;
    for (int c = 2; c <= 5; c++) begin
      open_ctx(c, 1'b0, (c % 2) ? 8'b1111_0000 : 8'b0000_1111, 32);
      bind_layer(0, c - 2, c, FMT_RGBA8, base + 40'h10_0000 * c, 0, 2048, w, h, 8'h50 + c, 50 + c);
    end
    open_ctx(1, 1'b0, 8'b1111_1111, 32);
    bind_layer(1, 0, 1, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h51, 51);
    in_rate  = 100;
    out_rate = 100;
    req_rate = 100;
    rsp_rate = 100;
    lat_min  = 100;
    lat_max  = 200;

    // fill the MSHRs with misses of the limited contexts on eye 0
    $display("[%0d] mshr_reserve: contexts 2 to 5 limited with their reads held", cycle);
    for (int c = 2; c <= 5; c++) begin
      hold_rsp[c] = 1'b1;
      ctx_limited[c] <= 1'b1;
    end
    lead_low[0] <= 1'b1;
    @(posedge clk);
    peak = 0;
    for (int k = 0; k < 400; k++) begin
      int     c = 2 + k % 4;
      longint cu = longint'($urandom_range((w - 40) * 256));
      longint cv = longint'($urandom_range((h - 40) * 256));
      stim.push_back(make_slot(0, 1'b0, c, c - 2, 0, 2 * (k / 4), 0, 1'b1, 1'b1, cu, cv, 8 * 256,
                               256, -256, 8 * 256, 2 * 256));
    end
    while (stim.size() != 0 || expect_q[0].size() != 0) begin
      @(posedge clk);
      flicker_limited();
      if (limited_misses() > peak) peak = limited_misses();
    end
    repeat (400) @(posedge clk);
    if (limited_misses() > peak) peak = limited_misses();
    $display("[%0d] mshr_reserve: limited contexts hold %0d misses (peak %0d, bound %0d)", cycle,
             limited_misses(), peak, TC_MSHRS - MSHR_RESERVE);

    // run misses of the unlimited context 1 on eye 1 beside them
    $display("[%0d] mshr_reserve: unlimited context 1 on eye 1", cycle);
    eye1_before = out_stream[1];
    eye1_sent = 0;
    for (int k = 0; k < 300; k++) begin
      longint cu = longint'(k * 3 + 8) * 256;
      longint cv = longint'((k % 5) * 90 + 20) * 256;
      stim.push_back(make_slot(1, 1'b0, 1, 0, 0, 2 * (k % 500), 2 * (k / 500), 1'b1, 1'b1, cu, cv,
                               300, 20, -20, 300, 40));
      eye1_sent++;
      // keep limited passes coming on eye 0 too
      if (k % 10 == 0) begin
        stim.push_back(make_slot(0, 1'b0, 2 + (k / 10) % 4, (k / 10) % 4, 0, 2 * k, 8, 1'b1, 1'b1,
                                 longint'($urandom_range((w - 40) * 256)),
                                 longint'($urandom_range((h - 40) * 256)), 8 * 256, 256, -256,
                                 8 * 256, 2 * 256));
      end
    end
    waited = 0;
    while ((stim.size() != 0 || expect_q[1].size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
      flicker_limited();
      if (limited_misses() > peak) peak = limited_misses();
    end
    $display("[%0d] mshr_reserve: eye 1 sent %0d of %0d slots in %0d cycles, limited peak %0d misses",
             cycle, out_stream[1] - eye1_before, eye1_sent, waited, peak);
    if (out_stream[1] - eye1_before != eye1_sent) begin
      fail($sformatf("eye 1 slots of the unlimited context stalled (%0d of %0d out)",
                     out_stream[1] - eye1_before, eye1_sent));
    end
    if (peak > TC_MSHRS - MSHR_RESERVE) begin
      fail($sformatf("limited contexts held %0d misses, over %0d", peak, TC_MSHRS - MSHR_RESERVE));
    end
    if (peak < TC_MSHRS - MSHR_RESERVE - 8) begin
      fail($sformatf("limited contexts held only %0d misses, the reserve was never reached", peak));
    end

    // let the held reads return
    for (int c = 2; c <= 5; c++) begin
      hold_rsp[c] = 1'b0;
      ctx_limited[c] <= 1'b0;
    end
    lead_low[0] <= 1'b0;
    drain("held reads returned");
    in_rate  = 80;
    out_rate = 85;
    req_rate = 80;
    rsp_rate = 90;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // passes of a real-time and a best-effort context whose misses outnumber
  // the MSHR offers of one cycle, so they allocate over several cycles
  task automatic test_pins();
    longint base = 40'hE0_0000_0000;
    int     spread;
    int     pinned;
    int     pending;
    open_ctx(1, 1'b0, 8'b0000_1111, 64);
    open_ctx(6, 1'b1, 8'b1111_0000, 24);
    glb.be_mshr_max = 8'd24;
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h61, 61);
    bind_layer(1, 1, 6, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h62, 62);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;
    spread_passes = 0;
    spread_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] pins: round %0d, 8x minification on both contexts", cycle, round);
      for (int k = 0; k < 200; k++) begin
        bit     be = (k % 3 == 2);
        longint cu = longint'($urandom_range(900 * 256));
        longint cv = longint'($urandom_range(440 * 256));
        stim.push_back(make_slot(be ? 1 : 0, be, be ? 6 : 1, be ? 1 : 0, 0, 2 * (k % 400),
                                 2 * round, 1'b1, 1'b1, cu, cv, 8 * 256, 256, -256, 8 * 256,
                                 4 * 256));
      end
      drain("pins");

      // every pin is released and no line stays pending once all slots left
      pinned = 0;
      pending = 0;
      for (int b = 0; b < TC_BANKS; b++) begin
        for (int l = 0; l < 128; l++) begin
          if (tags_pins[b][l] != '0) pinned++;
          if (tags_state[b][l] == 2'd1) pending++;
        end
      end
      $display("[%0d] pins: %0d passes allocated over several cycles, %0d lines pinned, %0d pending",
               cycle, spread_passes, pinned, pending);
      if (pinned != 0) fail($sformatf("%0d lines keep a pin with no slot inside", pinned));
      if (pending != 0) fail($sformatf("%0d lines stay pending with no read out", pending));
    end
    spread_on = 1'b0;
    if (spread_passes == 0) fail("no pass allocated over several cycles");
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // A best-effort quad whose first slot is queued while its last slot parks
  // for retry must not take the output ahead of the eyes.
  task automatic test_bequad();
    longint    base = 40'hB8_0000_0000;
    pdiv_out_t first_slot;
    pdiv_out_t last_slot;
    longint    waited;
    int        eye0_before;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h71, 71);
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h72, 72);
    in_rate  = 100;
    out_rate = 100;

    $display("[%0d] bequad: warm both windows", cycle);
    for (int k = 0; k < 600; k++) stim.push_back(hit_slot((k % 2) * 2, k));
    drain("warm");

    // first slot hits, last slot misses while context 6 may not read
    $display("[%0d] bequad: context 6 quad with its last slot parked", cycle);
    ctx_rd_ok[6] <= 1'b0;
    @(posedge clk);
    first_slot = hit_slot(2, 0);
    first_slot.slot.last = 1'b0;
    last_slot = make_slot(0, 1'b1, 6, 1, 0, 2, 0, 1'b0, 1'b1, 150 * 256, 120 * 256, 200, 20, -20,
                          200, 30);
    stim.push_back(first_slot);
    repeat (40) @(posedge clk);
    stim.push_back(last_slot);
    repeat (40) @(posedge clk);

    // the eye keeps going while the quad waits for room
    eye0_before = out_stream[0];
    for (int k = 0; k < 300; k++) stim.push_back(hit_slot(0, k));
    waited = 0;
    while ((stim.size() != 0 || expect_q[0].size() != 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] bequad: eye 0 sent %0d of 300 slots in %0d cycles, context 6 holds %0d slots",
             cycle, out_stream[0] - eye0_before, waited, expect_q[NUM_EYES+6].size());
    if (out_stream[0] - eye0_before != 300) begin
      fail($sformatf("eye 0 waited on a best-effort quad (%0d of 300 slots out)",
                     out_stream[0] - eye0_before));
    end
    if (expect_q[NUM_EYES+6].size() != 2) begin
      fail($sformatf("context 6 quad left without read permission (%0d slots inside)",
                     expect_q[NUM_EYES+6].size()));
    end

    // give the context room, and the quad completes
    ctx_rd_ok[6] <= 1'b1;
    drain("context 6 has room");
    in_rate  = 80;
    out_rate = 85;
  endtask

  // request a sweep of one key and wait for it to complete
  task automatic sweep(int key, output longint took);
    longint start = cycle;
    int     dones = sweep_dones;
    sweep_key   <= 8'(key);
    sweep_valid <= 1'b1;
    @(posedge clk);
    while (!sweep_ready) @(posedge clk);
    sweep_valid <= 1'b0;
    while (sweep_dones == dones && cycle - start < 20000) @(posedge clk);
    took = cycle - start;
    if (sweep_dones != dones + 1) fail($sformatf("sweep of key %0h did not complete", key));
    $display("[%0d] sweep of key %0h done after %0d cycles", cycle, key, took);
  endtask

  // slots over a 40 x 16 texel window of one layer
  task automatic window_slots(int eye, int c, int layer, int n, int y);
    for (int k = 0; k < n; k++) begin
      longint cu = longint'($urandom_range(40 * 256)) + 256;
      longint cv = longint'($urandom_range(16 * 256)) + 256;
      stim.push_back(make_slot(eye, 1'b0, c, layer, 0, 2 * (k % 500), y, 1'b1, 1'b1, cu, cv, 200,
                               20, -20, 200, 30));
    end
  endtask

  // Two contexts cache lines under one surface key. The key is swept while
  // misses on it are still filling, then given to a binding of other memory
  // at the same texel positions, which must read that memory.
  task automatic test_sweep();
    longint base = 40'hD0_0000_0000;
    longint took;
    int     key = 8'h5c;
    int     reads_before;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(3, 1'b0, 8'b1111_0000, 32);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, key, 51);
    bind_layer(1, 0, 3, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, key, 52);

    $display("[%0d] sweep: warm both layers under key %0h", cycle, key);
    window_slots(0, 1, 0, 800, 0);
    window_slots(1, 3, 0, 800, 0);
    drain("warm");

    $display("[%0d] sweep: misses on the key in flight at the request", cycle);
    lat_min = 600;
    lat_max = 900;
    for (int k = 0; k < 40; k++) begin
      stim.push_back(make_slot(k % 2, 1'b0, 1 + 2 * (k % 2), 0, 0, 2 * k, 4, 1'b1, 1'b1,
                               longint'(60 + 3 * k) * 256, 100 * 256, 256, 0, 0, 256, 20));
    end
    // let every slot reach the compare stage before the key leaves the bindings
    wait_stim(0);
    while (in_valid) @(posedge clk);
    repeat (30) @(posedge clk);
    if (mem_q.size() == 0) fail("no miss on the key in flight at the sweep request");
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      bind_cfg[eye][0][0].surface = 8'(key + 1);
      bind_cfg[eye][1][0].surface = 8'(key + 1);
    end
    @(posedge clk);
    sweep(key, took);
    if (pending_slots() != 0) fail("sweep done with slots on the key still inside");
    lat_min = 20;
    lat_max = 400;
    drain("in flight");

    $display("[%0d] sweep: key %0h given to other memory at the same positions", cycle, key);
    bind_layer(0, 0, 1, FMT_RGBA8, base + 40'h20_0000, 0, 1024, 200, 150, key, 53);
    reads_before = reads_ctx[1];
    window_slots(0, 1, 0, 400, 2);
    drain("rebound key");
    if (reads_ctx[1] == reads_before) fail("no line was read again after the sweep");

    $display("[%0d] sweep: an idle sweep of an unused key", cycle);
    sweep(8'hee, took);
    if (took > 20) fail($sformatf("sweep of an unused key took %0d cycles", took));
  endtask

  // ------------------------------------------------------------------
  // main
  // ------------------------------------------------------------------

  // one group slot at (x, y): pixel p of quad q sits at column 2q + p % 2 and
  // row p / 2 of the group, and its texel position steps by (dux, dvx) per
  // column and (duy, dvy) per row from (cu, cv), in 1/256 texel
  function automatic pdiv_out_t make_group(
      int eye, bit be, int c, int layer, int plane, int x, int y, bit first, bit last, longint cu,
      longint cv, longint dux, longint dvx, longint duy, longint dvy, logic [GROUP_PIX-1:0] mask);
    pdiv_out_t d = make_slot(eye, be, c, layer, plane, x, y, first, last, cu, cv, dux, dvx, duy,
                             dvy, 0);
    d.slot.group = 1'b1;
    d.slot.quad = '0;
    d.slot.mask = mask;
    d.slot.live_quads = '1;
    for (int i = 0; i < GROUP_PIX; i++) begin
      int     col = 2 * (i / NUM_PIX) + (i % 2);
      int     row = (i % NUM_PIX) / 2;
      longint u = cu + col * dux + row * duy;
      longint v = cv + col * dvx + row * dvy;
      d.uv[i].u = UV_W'(u * STIM_UV_SCALE);
      d.uv[i].v = UV_W'(v * STIM_UV_SCALE);
      d.uv[i].border = 1'b0;
    end
    return d;
  endfunction

  // one quad slot for quad q of the group at (x, y)
  function automatic pdiv_out_t make_group_quad(
      int eye, bit be, int c, int layer, int plane, int x, int y, int q, bit first, bit last,
      longint cu, longint cv, longint dux, longint dvx, longint duy, longint dvy, longint ca,
      logic [GROUP_PIX-1:0] mask);
    pdiv_out_t d = make_slot(eye, be, c, layer, plane, x, y, first, last, cu + 2 * q * dux,
                             cv + 2 * q * dvx, dux, dvx, duy, dvy, ca);
    d.slot.group = 1'b0;
    d.slot.quad = 2'(q);
    d.slot.mask = mask & (GROUP_PIX'(4'hf) << (NUM_PIX * q));
    d.slot.live_quads = '1;
    return d;
  endfunction

  // a random coverage mask: whole, cut at the right or a random rectangle
  function automatic logic [GROUP_PIX-1:0] random_mask();
    logic [GROUP_PIX-1:0] m = '1;
    case ($urandom_range(3))
      0: m = '1;
      1: m = {GROUP_PIX{1'b1}} >> (NUM_PIX * int'($urandom_range(1, 2)));
      2: begin
        for (int i = 0; i < GROUP_PIX; i++) m[i] = ($urandom_range(2) != 0);
      end
      default: begin
        int lo = int'($urandom_range(0, 5));
        int hi = int'($urandom_range(lo, 5));
        for (int i = 0; i < GROUP_PIX; i++) begin
          int col = 2 * (i / NUM_PIX) + (i % 2);
          m[i] = (col >= lo) && (col <= hi) && ((i % NUM_PIX) / 2 == 0 || $urandom_range(4) != 0);
        end
      end
    endcase
    return m;
  endfunction

  // Push one group: a homography layer, a mesh layer in quad slots and a
  // YUV layer in two group slots, each present at random, over a window.
  task automatic push_mixed_group(int eye, bit be, int c, int x, int y, longint scale, int win_w,
                                  int win_h, bit yuv_layer);
    pdiv_out_t            group_q[$];
    logic [GROUP_PIX-1:0] covered = random_mask();
    longint               cu = longint'($urandom_range(win_w * 256));
    longint               cv = longint'($urandom_range(win_h * 256));
    longint               rot = longint'($urandom_range(scale / 4)) - scale / 8;
    bit                   bank = 1'($urandom_range(1));
    if ($urandom_range(3) != 0) begin
      group_q.push_back(make_group(eye, be, c, 0, 0, x, y, 1'b0, 1'b0, cu, cv, scale, rot, -rot,
                                   scale, covered));
    end
    if ($urandom_range(2) != 0) begin
      for (int q = 0; q < GROUP_QUADS; q++) begin
        if ((covered & (GROUP_PIX'(4'hf) << (NUM_PIX * q))) != '0 || $urandom_range(3) == 0) begin
          group_q.push_back(make_group_quad(eye, be, c, 1, 0, x, y, q, 1'b0, 1'b0, cu + 300,
                                            cv + 200, scale, rot, -rot, scale,
                                            longint'($urandom_range(60)), covered));
        end
      end
    end
    if (yuv_layer && $urandom_range(2) != 0) begin
      for (int pl = 0; pl < 2; pl++) begin
        group_q.push_back(make_group(eye, be, c, 2, pl, x, y, 1'b0, 1'b0, cu / 2, cv / 2, scale,
                                     rot, -rot, scale, covered));
      end
    end
    if (group_q.size() == 0) begin
      group_q.push_back(make_group(eye, be, c, 0, 0, x, y, 1'b0, 1'b0, cu, cv, scale, rot, -rot,
                                   scale, covered));
      group_q[0].slot.bg = 1'b1;
    end
    foreach (group_q[k]) begin
      group_q[k].slot.bind_bank = bank;
      group_q[k].slot.first = (k == 0);
      group_q[k].slot.last = (k == group_q.size() - 1);
      stim.push_back(group_q[k]);
    end
  endtask

  // Group slots and mixed groups of both eyes and a best-effort context.
  task automatic test_group();
    longint base = 40'hC0_0000_0000;
    open_ctx(1, 1'b0, 8'hff, 64);
    open_ctx(6, 1'b1, 8'b0000_1111, 16);
    for (int e = 0; e < NUM_EYES; e++) begin
      bind_layer(e, 0, 1, FMT_RGBA8, base, 0, 2048, 300, 200, 8'h41, 41);
      bind_layer(e, 1, 1, FMT_RGB10A2, base + 40'h10_0000, 0, 2048, 300, 200, 8'h42, 42);
      bind_layer(e, 2, 1, FMT_YUV420, base + 40'h20_0000, base + 40'h30_0000, 1024, 300, 200,
                 8'h43, 43);
    end
    bind_layer(0, 3, 6, FMT_RGBA8, base + 40'h40_0000, 0, 2048, 300, 200, 8'h44, 44);

    $display("[%0d] group: display groups, unit scale and 1.5x", cycle);
    for (int k = 0; k < 1500; k++) begin
      push_mixed_group(k % 2, 1'b0, 1, GROUP_WIDTH * (k % 300), 2 * (k / 300),
                       (k % 3 == 0) ? 384 : 256, 260, 180, 1'b1);
      if (k % 300 == 299) begin
        wait_stim(200);
        $display("[%0d] %0d groups queued, %0d slots out, %0d reads", cycle, k + 1, slots_out,
                 reads);
      end
    end
    drain("display groups");

    $display("[%0d] group: writeback groups of context 6 beside both eyes", cycle);
    toggle_rd_ok = 1'b1;
    for (int k = 0; k < 1200; k++) begin
      if (k % 3 == 2) begin
        pdiv_out_t d;
        logic [GROUP_PIX-1:0] covered = random_mask();
        d = make_group(0, 1'b1, 6, 3, 0, GROUP_WIDTH * (k % 200), 2 * (k / 200), 1'b1, 1'b1,
                       longint'($urandom_range(250 * 256)), longint'($urandom_range(180 * 256)),
                       512, 40, -40, 512, covered);
        stim.push_back(d);
      end else begin
        push_mixed_group(k % 2, 1'b0, 1, GROUP_WIDTH * (k % 300), 2 * (k / 300), 256, 260, 180,
                         1'b0);
      end
      if (k % 300 == 299) begin
        wait_stim(200);
        $display("[%0d] %0d groups queued, %0d slots out, %0d reads", cycle, k + 1, slots_out,
                 reads);
      end
    end
    drain("writeback groups");
    toggle_rd_ok = 1'b0;
    if (out_stream[NUM_EYES+6] == 0) fail("no writeback group came out");
  endtask

  // count groups sent from the staging buffer
  int staged_groups = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.drain_start) staged_groups++;
  end

  // Writeback groups at scale 1/8 put their pixels eight texels apart, so a
  // group of several layers can need many lines of one set. Two-way masks.
  task automatic test_group8();
    longint base = 40'hD0_0000_0000;
    open_ctx(1, 1'b0, 8'b0000_0011, 64);
    open_ctx(5, 1'b1, 8'b0000_1100, 24);
    open_ctx(6, 1'b1, 8'b0011_0000, 24);
    glb.be_mshr_max = 8'd40;
    for (int l = 0; l < NUM_LAYERS - 1; l++) begin
      bind_layer(0, l, 5, FMT_RGBA8, base + 40'h100_0000 * l, 0, 8192, 2000, 1000, 8'h50 + l,
                 50 + l);
      bind_layer(1, l, 6, FMT_RGBA8, base + 40'h100_0000 * (l + 4), 0, 8192, 2000, 1000,
                 8'h58 + l, 58 + l);
    end
    bind_layer(0, 3, 1, FMT_RGBA8, base + 40'h800_0000, 0, 8192, 2000, 1000, 8'h60, 60);
    bind_cfg[1][0][3] = bind_cfg[0][0][3];
    lat_min = 150;
    lat_max = 400;

    $display("[%0d] group8: writeback groups at 1/8 of three layers, two-way masks", cycle);
    for (int k = 0; k < 600; k++) begin
      int     c = (k % 2) ? 6 : 5;
      longint cu = longint'($urandom_range(1900 * 256));
      longint cv = longint'($urandom_range(900 * 256));
      longint rot = longint'($urandom_range(2048)) - 1024;
      int     layers = int'($urandom_range(1, NUM_LAYERS - 1));
      bit     bank = 1'($urandom_range(1));
      logic [GROUP_PIX-1:0] covered = random_mask();
      for (int l = 0; l < layers; l++) begin
        stim.push_back(make_group(k % 2, 1'b1, c, l, 0, GROUP_WIDTH * (k % 3), 2 * (k / 3),
                                  l == 0, l == layers - 1, cu + 97 * l * 256, cv + 31 * l * 256,
                                  8 * 256, rot, -rot, 8 * 256, covered));
        stim[$].slot.bind_bank = bank;
      end
      if (k % 4 == 0) begin
        stim.push_back(make_group(k % 2 == 0 ? 0 : 1, 1'b0, 1, 3, 0, GROUP_WIDTH * (k % 300),
                                  2 * (k / 300), 1'b1, 1'b1, longint'($urandom_range(1900 * 256)),
                                  longint'($urandom_range(900 * 256)), 8 * 256, rot, -rot,
                                  8 * 256, '1));
      end
      if (k % 100 == 99) begin
        wait_stim(100);
        $display("[%0d] %0d writeback groups queued, %0d slots out, %0d reads", cycle, k + 1,
                 slots_out, reads);
      end
    end
    drain("scale 1/8");
    $display("[%0d] group8: %0d groups went out through staging", cycle, staged_groups);
    if (staged_groups == 0) fail("no group needed staging, so the test shows nothing");
    lat_min = 20;
    lat_max = 400;
  endtask

  // A best-effort group whose slots are all queued but whose lines wait on
  // held responses must not hold the output while both eyes have work.
  // A halt of its context then completes it with fill slots.
  task automatic test_begroup();
    longint    base = 40'hE0_0000_0000;
    longint    waited;
    int        eyes_before;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h71, 71);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h72, 72);
    in_rate  = 100;
    out_rate = 100;

    $display("[%0d] begroup: warm the display window", cycle);
    for (int k = 0; k < 600; k++) stim.push_back(hit_slot(k % 2, k));
    drain("warm");

    $display("[%0d] begroup: context 6 group queued with its responses held", cycle);
    hold_rsp[6] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      stim.push_back(make_group(0, 1'b1, 6, 1, 0, 0, 0, k == 0, k == 2,
                                longint'(40 + 30 * k) * 256, 100 * 256, 256, 0, 0, 256, '1));
    end
    while (stim.size() != 0 || in_valid) @(posedge clk);
    repeat (60) @(posedge clk);

    eyes_before = out_stream[0] + out_stream[1];
    for (int k = 0; k < 400; k++) stim.push_back(hit_slot(k % 2, k));
    waited = 0;
    while ((stim.size() != 0 || expect_q[0].size() != 0 || expect_q[1].size() != 0)
           && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] begroup: eyes sent %0d of 400 slots in %0d cycles, context 6 holds %0d slots",
             cycle, out_stream[0] + out_stream[1] - eyes_before, waited,
             expect_q[NUM_EYES+6].size());
    if (out_stream[0] + out_stream[1] - eyes_before != 400) begin
      fail("the eyes waited on a best-effort group whose lines were pending");
    end
    if (expect_q[NUM_EYES+6].size() != 3) fail("the best-effort group left with pending lines");
    hold_rsp[6] = 1'b0;
    drain("responses released");

    $display("[%0d] begroup: halt context 6 inside a started group", cycle);
    lat_min = 200;
    lat_max = 400;
    out_rate = 30;
    for (int g = 0; g < 40; g++) begin
      for (int k = 0; k < 4; k++) begin
        stim.push_back(make_group(0, 1'b1, 6, 1, 0, GROUP_WIDTH * g, 2, k == 0, k == 3,
                                  longint'($urandom_range(180 * 256)),
                                  longint'($urandom_range(130 * 256)), 300, 20, -20, 300, '1));
      end
      stim.push_back(hit_slot(g % 2, g));
    end
    waited = 0;
    while (!(u_dut.u_out.locked_r && int'(u_dut.u_out.lock_queue_r) == NUM_EYES + 6)
           && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail("no context 6 group started");
    halt_context(6);
    drain("halted inside a group");
    clear_context(6);
    in_rate  = 80;
    out_rate = 85;
    lat_min = 20;
    lat_max = 400;
  endtask

  // A best-effort group that has started must complete and free the output:
  // halted while the output sends it, halted while its later slots wait in
  // the retry buffer, and with lines that its own later slots replace and
  // read again.
  localparam int GROUP_END_BOUND = 400;

  task automatic test_begroup_end();
    longint base = 40'hE8_0000_0000;
    longint waited;
    int     eyes_before;
    int     be_before;
    int     tx[3];
    int     ty[3];
    int     order[5] = '{0, 1, 2, 0, 1};
    int     staged_before;
    int     refetched;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(6, 1'b1, 8'b0011_0000, 16);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h74, 74);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h75, 75);
    bind_layer(0, 2, 6, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h76, 76);
    in_rate  = 100;
    out_rate = 100;

    $display("[%0d] begroup_end: warm the windows", cycle);
    for (int k = 0; k < 900; k++) stim.push_back(hit_slot(k % 3, k));
    drain("warm");

    // halt context 6 while the output sends one of its groups
    $display("[%0d] begroup_end: halt context 6 while its group goes out", cycle);
    lat_min  = 200;
    lat_max  = 400;
    out_rate = 30;
    for (int g = 0; g < 40; g++) begin
      for (int k = 0; k < 4; k++) begin
        stim.push_back(make_group(0, 1'b1, 6, 1, 0, GROUP_WIDTH * g, 4, k == 0, k == 3,
                                  longint'($urandom_range(180 * 256)),
                                  longint'($urandom_range(130 * 256)), 300, 20, -20, 300, '1));
      end
      stim.push_back(hit_slot(g % 2, g));
    end
    waited = 0;
    while (!(u_dut.u_out.locked_r && int'(u_dut.u_out.lock_queue_r) == NUM_EYES + 6)
           && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail("no context 6 group started");
    halt_context(6);
    waited = 0;
    while (u_dut.u_out.locked_r && int'(u_dut.u_out.lock_queue_r) == NUM_EYES + 6
           && waited < GROUP_END_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] begroup_end: the halted group freed the output in %0d cycles (bound %0d)",
             cycle, waited, GROUP_END_BOUND);
    if (waited >= GROUP_END_BOUND) fail("a started group of a halted context kept the output");
    drain("halted while sending");
    clear_context(6);
    out_rate = 100;

    // halt context 6 while the later slots of a group wait in its retry buffer
    $display("[%0d] begroup_end: later slots of a group parked, then the context halted", cycle);
    be_before = out_stream[NUM_EYES+6];
    stim.push_back(hit_slot(2, 0));
    stim[$].slot.last = 1'b0;
    while (stim.size() != 0 || in_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    ctx_rd_ok[6] <= 1'b0;
    @(posedge clk);
    for (int k = 1; k < 3; k++) begin
      stim.push_back(make_group(0, 1'b1, 6, 1, 0, 0, 6, 1'b0, k == 2,
                                longint'(60 + 40 * k) * 256, 100 * 256, 256, 0, 0, 256, '1));
    end
    eyes_before = out_stream[0] + out_stream[1];
    for (int k = 0; k < 400; k++) stim.push_back(hit_slot(k % 2, k));
    waited = 0;
    while ((stim.size() != 0 || expect_q[0].size() != 0 || expect_q[1].size() != 0)
           && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] begroup_end: eyes sent %0d of 400 slots in %0d cycles, context 6 holds %0d slots, %0d parked",
             cycle, out_stream[0] + out_stream[1] - eyes_before, waited,
             expect_q[NUM_EYES+6].size(), u_dut.retry_count_r[6]);
    if (out_stream[0] + out_stream[1] - eyes_before != 400) begin
      fail("the eyes waited on a best-effort group with parked slots");
    end
    if (u_dut.retry_count_r[6] == 0) fail("no slot of the group parked, so the case is void");
    halt_context(6);
    waited = 0;
    while (expect_q[NUM_EYES+6].size() != 0 && waited < GROUP_END_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] begroup_end: the parked group completed %0d cycles after the halt (bound %0d)",
             cycle, waited, GROUP_END_BOUND);
    if (waited >= GROUP_END_BOUND) fail("a group with parked slots did not complete after a halt");
    if (out_stream[NUM_EYES+6] - be_before != 3) fail("the parked group lost slots");
    drain("halted while parked");
    ctx_rd_ok[6] <= 1'b1;
    clear_context(6);

    // Five slots of one group take tiles A, B, C, A, B of one set in two
    // ways, so the group is staged and its later slots read A and B again.
    $display("[%0d] begroup_end: one group over three lines of a set in two ways", cycle);
    lat_min = 100;
    lat_max = 300;
    same_set_tiles(128, 256, 8'h76, tx, ty);
    staged_before = staged_groups;
    be_before = out_stream[NUM_EYES+6];
    foreach (order[k]) begin
      int t = order[k];
      stim.push_back(make_group(0, 1'b1, 6, 2, 0, 0, 8, k == 0, k == 4,
                                longint'(8 * tx[t] + 3) * 256, longint'(2 * ty[t]) * 256 + 192,
                                32, 0, 0, 32, '1));
    end
    eyes_before = out_stream[0] + out_stream[1];
    for (int k = 0; k < 400; k++) stim.push_back(hit_slot(k % 2, k));
    waited = 0;
    while ((stim.size() != 0 || pending_slots() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    refetched = 0;
    for (int t = 0; t < 2; t++) begin
      longint unsigned a = base + 40'h20_0000 + longint'(2 * ty[t]) * 4096 + 32 * tx[t];
      if (line_reads.exists(a) && line_reads[a] > 1) refetched++;
    end
    $display("[%0d] begroup_end: %0d of 5 slots out in %0d cycles, %0d groups staged, %0d of lines A and B read again",
             cycle, out_stream[NUM_EYES+6] - be_before, waited, staged_groups - staged_before,
             refetched);
    if (out_stream[NUM_EYES+6] - be_before != 5) fail("the group over one set did not complete");
    if (out_stream[0] + out_stream[1] - eyes_before != 400) begin
      fail("the eyes lost slots beside the group over one set");
    end
    if (refetched == 0) fail("no line of the group was read again, so the case is void");
    drain("group over one set");
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // Eye 1 shows a layer of context 3, whose responses are held. Groups of
  // eye 1 that have sent their first slot and wait on that layer must not
  // hold the output, so eye 0 keeps sending. Once the responses return,
  // eye 1's slots leave in order with their texels.
  localparam int EYE_HOLD_BOUND = 5000;

  task automatic test_eye_hold();
    longint base = 40'hF0_0000_0000;
    longint waited;
    int     eye0_before;
    int     eye1_held;
    open_ctx(1, 1'b0, 8'b0000_1111, 32);
    open_ctx(3, 1'b0, 8'b1111_0000, 32);
    bind_layer(0, 0, 1, FMT_RGBA8, base, 0, 1024, 200, 150, 8'h81, 81);
    bind_cfg[1][0][0] = bind_cfg[0][0][0];
    bind_cfg[1][1][0] = bind_cfg[0][1][0];
    bind_layer(1, 1, 3, FMT_RGBA8, base + 40'h10_0000, 0, 1024, 200, 150, 8'h82, 82);
    in_rate  = 100;
    out_rate = 100;

    $display("[%0d] eye_hold: warm the window of context 1", cycle);
    for (int k = 0; k < 600; k++) stim.push_back(hit_slot(k % 2, k));
    drain("warm");

    // groups of eye 1: a slot of context 1, then one of context 3
    $display("[%0d] eye_hold: eye 1 groups over a layer of context 3, its responses held", cycle);
    hold_rsp[3] = 1'b1;
    for (int g = 0; g < 4; g++) begin
      stim.push_back(make_group(1, 1'b0, 1, 0, 0, GROUP_WIDTH * g, 40, 1'b1, 1'b0,
                                longint'(4 + 6 * g) * 256, 6 * 256, 200, 0, 0, 200, '1));
      stim.push_back(make_group(1, 1'b0, 3, 1, 0, GROUP_WIDTH * g, 40, 1'b0, 1'b1,
                                longint'(20 + 30 * g) * 256, 50 * 256, 256, 0, 0, 256, '1));
    end
    while (stim.size() != 0 || in_valid) @(posedge clk);
    repeat (60) @(posedge clk);

    $display("[%0d] eye_hold: 400 slots of eye 0 beside them", cycle);
    eye0_before = out_stream[0];
    for (int k = 0; k < 400; k++) stim.push_back(hit_slot(0, k));
    waited = 0;
    while ((stim.size() != 0 || expect_q[0].size() != 0) && waited < EYE_HOLD_BOUND) begin
      @(posedge clk);
      waited++;
    end
    eye1_held = expect_q[1].size();
    $display("[%0d] eye_hold: eye 0 sent %0d of 400 slots in %0d cycles (bound %0d), eye 1 holds %0d slots",
             cycle, out_stream[0] - eye0_before, waited, EYE_HOLD_BOUND, eye1_held);
    if (out_stream[0] - eye0_before != 400) begin
      fail("eye 0 waited on a group of eye 1 that waits on context 3");
    end
    if (eye1_held == 0) fail("no slot of eye 1 waited on context 3, so the case is void");

    $display("[%0d] eye_hold: release the responses of context 3", cycle);
    hold_rsp[3] = 1'b0;
    drain("released");
    if (out_stream[1] < 8) fail("eye 1 lost slots");
    in_rate  = 80;
    out_rate = 85;
  endtask

  // one group slot of a best-effort or display context over a single tile
  function automatic pdiv_out_t tile_group(int eye, bit be, int c, int layer, int x, int y,
                                           bit first, bit last, int tx, int ty);
    return make_group(eye, be, c, layer, 0, x, y, first, last, longint'(8 * tx + 3) * 256,
                      longint'(2 * ty) * 256 + 192, 32, 0, 0, 32, '1);
  endfunction

  // wait until the slot driver has taken every stimulus and the passes are looked up
  task automatic settle(int cycles);
    while (stim.size() != 0 || in_valid) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  // A group of best-effort context 6 pins both ways of one set with its
  // first two slots, and its third slot parks while the context has no read
  // permission. A display pass of context 2 then misses in that set with the
  // same two-way mask. Once the permission returns, the parked slot must get
  // to the compare stage, so that the group goes out and frees the ways.
  localparam int WAY_WAIT_BOUND = 5000;

  task automatic test_rt_way_wait();
    longint base = 40'hF8_0000_0000;
    longint waited;
    int     tx[3];
    int     ty[3];
    open_ctx(2, 1'b0, 8'b0000_0011, 32);
    open_ctx(6, 1'b1, 8'b0000_0011, 16);
    bind_layer(1, 0, 2, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h91, 91);
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h91, 92);
    same_set_tiles(128, 256, 8'h91, tx, ty);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;

    // Hold the last slot by the shared best-effort MSHR share, which is no
    // limit of the context's own, so the group is not set aside.
    $display("[%0d] rt_way_wait: a group of context 6 pins both ways, its last slot parks", cycle);
    stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b1, 1'b0, tx[0], ty[0]));
    stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b0, 1'b0, tx[1], ty[1]));
    settle(400);
    glb.be_mshr_max = 8'd0;
    @(posedge clk);
    stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b0, 1'b1, 1, 0));
    settle(40);
    if (u_dut.retry_count_r[6] != 1) fail("the last slot of the group did not park");

    $display("[%0d] rt_way_wait: a display pass of context 2 misses in the pinned set", cycle);
    stim.push_back(tile_group(1, 1'b0, 2, 0, 0, 2, 1'b1, 1'b1, tx[0], ty[0]));
    for (int k = 0; k < 4; k++) begin
      stim.push_back(tile_group(1, 1'b0, 2, 0, GROUP_WIDTH * (k + 1), 2, 1'b1, 1'b1, 4 + k, 0));
    end
    settle(1000);
    $display("[%0d] rt_way_wait: compare stage holds a display pass %0d, eye 1 holds %0d slots",
             cycle, u_dut.u_tags.valid_r && !u_dut.u_tags.pass_r.slot.be, expect_q[1].size());
    if (expect_q[1].size() != 5) fail("the display pass did not wait, so the case is void");

    $display("[%0d] rt_way_wait: best-effort MSHR share back", cycle);
    glb.be_mshr_max = 8'd64;
    waited = 0;
    while (pending_slots() != 0 && waited < WAY_WAIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] rt_way_wait: %0d slots left %0d cycles after the share returned (bound %0d)",
             cycle, pending_slots(), waited, WAY_WAIT_BOUND);
    if (pending_slots() != 0) begin
      fail("the display pass held the compare stage against the retry that frees its ways");
    end
    drain("way wait");
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // name the context of each busy staging region, and an aside mark
  function automatic string stage_regions();
    string text = "";
    for (int r = 0; r < 2; r++) begin
      if (u_dut.u_out.stage_busy_r[r]) begin
        text = {text, $sformatf(" %0d:ctx%0d%s", r, u_dut.u_out.stage_ctx_r[r],
                                u_dut.u_out.stage_aside_r[r] ? "(aside)" : "")};
      end else begin
        text = {text, $sformatf(" %0d:free", r)};
      end
    end
    return text;
  endfunction

  function automatic bit staged(int c);
    for (int r = 0; r < 2; r++) begin
      if (u_dut.u_out.stage_busy_r[r] && u_dut.u_out.stage_ctx_r[r] == CTX_W'(c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Contexts 4, 5 and 6 are best-effort with the same two-way mask, and each
  // has a group of three slots of which two need one set of bank 0. Contexts
  // 5 and 6 start their groups and then lose their read permission, and the
  // group of context 4 comes last, its second slot in that set, its third in
  // a line of the set and one of the next bank. Every group must complete
  // with its own texels once the permission returns.
  localparam int PIN_CYCLE_BOUND = 20000;

  task automatic test_be_pin_cycle();
    longint base = 40'hFC_0000_0000;
    longint waited;
    int     tx[3];
    int     ty[3];
    int     fills_before;
    for (int c = 4; c < 7; c++) open_ctx(c, 1'b1, 8'b1100_0000, 8);
    for (int c = 4; c < 7; c++) begin
      bind_layer(0, c - 3, c, FMT_RGBA8, base + 40'h20_0000 * (c - 4), 0, 4096, 1024, 512, 8'h93,
                 93 + c);
    end
    same_set_tiles(128, 256, 8'h93, tx, ty);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;

    // start the groups of contexts 5 and 6, then hold their read permission
    $display("[%0d] be_pin_cycle: contexts 5 and 6 start groups on the set and stop reading", cycle);
    for (int c = 5; c < 7; c++) begin
      stim.push_back(tile_group(0, 1'b1, c, c - 3, 0, 0, 1'b1, 1'b0, tx[c-5], ty[c-5]));
      settle(40);
      ctx_rd_ok[c] <= 1'b0;
      @(posedge clk);
      stim.push_back(tile_group(0, 1'b1, c, c - 3, 0, 0, 1'b0, 1'b0, c - 3, 0));
      stim.push_back(tile_group(0, 1'b1, c, c - 3, 0, 0, 1'b0, 1'b1, tx[2], ty[2]));
      settle(40);
    end

    // add the group of context 4 behind them
    $display("[%0d] be_pin_cycle: context 4 needs the set", cycle);
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b1, 1'b0, 1, 1));
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b0, 1'b0, tx[2], ty[2]));
    stim.push_back(make_group(0, 1'b1, 4, 1, 0, 0, 0, 1'b0, 1'b1, longint'(8 * tx[0] + 7) * 256 + 200,
                              longint'(2 * ty[0]) * 256 + 192, 32, 0, 0, 32, '1));
    settle(600);
    $display("[%0d] be_pin_cycle: %0d slots inside, staging regions %s, parked %0d %0d %0d",
             cycle, pending_slots(), stage_regions(), u_dut.retry_count_r[4], u_dut.retry_count_r[5],
             u_dut.retry_count_r[6]);
    if (pending_slots() != 9) fail("a group left before the permission returned, so the case is void");

    // release the permission and wait for every group
    fills_before = fills_out;
    $display("[%0d] be_pin_cycle: read permission of contexts 5 and 6 back", cycle);
    ctx_rd_ok[5] <= 1'b1;
    ctx_rd_ok[6] <= 1'b1;
    waited = 0;
    while (pending_slots() != 0 && waited < PIN_CYCLE_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] be_pin_cycle: %0d slots left %0d cycles after the permission returned (bound %0d), %0d released as fill",
             cycle, pending_slots(), waited, PIN_CYCLE_BOUND, fills_out - fills_before);
    if (pending_slots() != 0) fail("the best-effort groups pinned each other for good");
    if (fills_out - fills_before != 0) begin
      fail($sformatf("%0d best-effort slots released as fill, expected none", fills_out - fills_before));
    end
    drain("pin cycle");
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // Best-effort context 4 shares its two ways with display context 2. The
  // group of context 4 pins both ways of a set with its first two slots, so
  // its third slot parks and the group is staged. Display passes then take
  // both ways and hold them while their reads stay out for DISPLAY_HOLD
  // cycles. The third slot must wait for the ways and complete with its own
  // texels, however long the display holds them.
  localparam int DISPLAY_HOLD = 6000;
  localparam int DISPLAY_PIN_BOUND = 20000;

  task automatic test_be_display_pins();
    longint base = 40'hF4_0000_0000;
    longint waited;
    int     tx[3];
    int     ty[3];
    int     fills_before;
    open_ctx(2, 1'b0, 8'b1100_0000, 32);
    open_ctx(4, 1'b1, 8'b1100_0000, 8);
    bind_layer(1, 0, 2, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h95, 95);
    bind_layer(0, 1, 4, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h95, 96);
    same_set_tiles(128, 256, 8'h95, tx, ty);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;

    // pin both ways with the group of context 4 and park its last slot
    $display("[%0d] be_display_pins: context 4 pins both ways of the set, its last slot parks", cycle);
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b1, 1'b0, tx[0], ty[0]));
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b0, 1'b0, tx[1], ty[1]));
    settle(40);
    ctx_rd_ok[4] <= 1'b0;
    @(posedge clk);
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b0, 1'b1, tx[2], ty[2]));
    settle(600);
    $display("[%0d] be_display_pins: staging regions %s, parked %0d", cycle, stage_regions(),
             u_dut.retry_count_r[4]);
    if (!(staged(4) && u_dut.retry_count_r[4] == 1)) begin
      fail("the group of context 4 was not staged with its last slot parked, so the case is void");
    end

    // let display passes take both ways and keep their reads out
    $display("[%0d] be_display_pins: display passes of context 2 take the set, reads held", cycle);
    hold_rsp[2] = 1'b1;
    stim.push_back(tile_group(1, 1'b0, 2, 0, 0, 2, 1'b1, 1'b1, tx[0], ty[0]));
    stim.push_back(tile_group(1, 1'b0, 2, 0, GROUP_WIDTH, 2, 1'b1, 1'b1, tx[1], ty[1]));
    settle(200);
    if (expect_q[1].size() != 2) fail("the display slots did not wait on their reads, so the case is void");

    // return the permission and hold the display reads well past the old staging timeout
    fills_before = fills_out;
    $display("[%0d] be_display_pins: read permission of context 4 back, display reads held %0d cycles",
             cycle, DISPLAY_HOLD);
    ctx_rd_ok[4] <= 1'b1;
    repeat (DISPLAY_HOLD) @(posedge clk);
    $display("[%0d] be_display_pins: %0d slots inside, display reads released", cycle,
             pending_slots());
    hold_rsp[2] = 1'b0;
    waited = 0;
    while (pending_slots() != 0 && waited < DISPLAY_PIN_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] be_display_pins: %0d slots left %0d cycles after the release (bound %0d), %0d released as fill",
             cycle, pending_slots(), waited, DISPLAY_PIN_BOUND, fills_out - fills_before);
    if (pending_slots() != 0) fail("the staged group did not complete once the display let its ways go");
    if (fills_out - fills_before != 0) begin
      fail($sformatf("%0d slots released as fill, expected none", fills_out - fills_before));
    end
    drain("display pins");
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // Best-effort contexts 4 and 5 have way masks that share no way. Context 5
  // starts a group and loses its read permission before the rest of it, so
  // the group stays partly queued. A group of context 4 must still go out
  // whole within DISJOINT_BOUND cycles, and both groups with their own texels.
  localparam int DISJOINT_BOUND = 5000;

  task automatic test_be_disjoint();
    longint base = 40'hF6_0000_0000;
    longint waited;
    int     fills_before;
    open_ctx(4, 1'b1, 8'b1100_0000, 8);
    open_ctx(5, 1'b1, 8'b0011_0000, 8);
    bind_layer(0, 1, 4, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h97, 97);
    bind_layer(0, 2, 5, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h97, 98);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;
    fills_before = fills_out;

    // leave a group of context 5 partly queued
    $display("[%0d] be_disjoint: context 5 starts a group and stops reading", cycle);
    stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b1, 1'b0, 0, 0));
    settle(40);
    ctx_rd_ok[5] <= 1'b0;
    @(posedge clk);
    stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b0, 1, 0));
    stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b1, 2, 0));
    settle(40);
    if (u_dut.retry_count_r[5] != 2) fail("the group of context 5 is not held in part, so the case is void");

    // send a group of context 4 beside it
    $display("[%0d] be_disjoint: context 4 sends a group on its own ways", cycle);
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b1, 1'b0, 0, 0));
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b0, 1'b0, 1, 0));
    stim.push_back(tile_group(0, 1'b1, 4, 1, 0, 0, 1'b0, 1'b1, 2, 0));
    settle(0);
    waited = 0;
    while (pending_slots() != 3 && waited < DISJOINT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] be_disjoint: %0d slots inside %0d cycles after the group of context 4 was sent (bound %0d)",
             cycle, pending_slots(), waited, DISJOINT_BOUND);
    if (pending_slots() != 3) fail("the group of context 4 waited on context 5, whose ways it does not share");

    // return the permission of context 5
    ctx_rd_ok[5] <= 1'b1;
    drain("disjoint");
    if (fills_out - fills_before != 0) begin
      fail($sformatf("%0d slots released as fill, expected none", fills_out - fills_before));
    end
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  // Best-effort contexts 5 and 6 share a two-way mask. A group of context 5
  // is left partly queued by its own limit: its read permission low, or its
  // read responses held with an MSHR_CAP of 2. Four groups of context 6 must
  // still come out within ASIDE_BOUND cycles, and every group with its own
  // texels once context 5 is let go.
  localparam int ASIDE_BOUND = 4000;

  task automatic be_aside_run(bit held, string what);
    longint base = 40'hF2_0000_0000;
    longint waited;
    int     fills_before;
    int     held_back;
    open_ctx(5, 1'b1, 8'b1100_0000, held ? 2 : 8);
    open_ctx(6, 1'b1, 8'b1100_0000, 8);
    bind_layer(0, 2, 5, FMT_RGBA8, base, 0, 4096, 1024, 512, 8'h99, 99);
    bind_layer(0, 1, 6, FMT_RGBA8, base + 40'h20_0000, 0, 4096, 1024, 512, 8'h99, 100);
    in_rate  = 100;
    out_rate = 100;
    lat_min  = 100;
    lat_max  = 300;
    fills_before = fills_out;

    // leave a group of context 5 partly queued on its own limit
    $display("[%0d] %s: context 5 starts a group and is held by its own %s", cycle, what,
             held ? "reads" : "read permission");
    if (held) begin
      hold_rsp[5] = 1'b1;
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b1, 1'b0, 0, 0));
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b0, 5, 0));
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b0, 10, 0));
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b1, 15, 0));
    end else begin
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b1, 1'b0, 0, 0));
      settle(40);
      ctx_rd_ok[5] <= 1'b0;
      @(posedge clk);
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b0, 5, 0));
      stim.push_back(tile_group(0, 1'b1, 5, 2, 0, 0, 1'b0, 1'b1, 10, 0));
    end
    settle(40);
    $display("[%0d] %s: context 5 parked %0d, partly queued %0d", cycle, what,
             u_dut.retry_count_r[5], u_dut.u_tags.partial_r[5]);
    if (u_dut.retry_count_r[5] == 0 || !u_dut.u_tags.partial_r[5]) begin
      fail("the group of context 5 is not held in part, so the case is void");
    end
    held_back = pending_slots();

    // send four groups of context 6 on the shared ways
    $display("[%0d] %s: context 6 sends four groups on the shared ways", cycle, what);
    for (int g = 0; g < 4; g++) begin
      stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b1, 1'b0, 2 * g, 1));
      stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b0, 1'b0, 2 * g + 1, 1));
      stim.push_back(tile_group(0, 1'b1, 6, 1, 0, 0, 1'b0, 1'b1, 2 * g, 2));
    end
    settle(0);
    waited = 0;
    while (pending_slots() != held_back && waited < ASIDE_BOUND) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] %s: %0d slots inside %0d cycles after context 6 sent its groups (bound %0d), staging regions%s",
             cycle, what, pending_slots(), waited, ASIDE_BOUND, stage_regions());
    if (pending_slots() != held_back) begin
      fail("context 6 waited on the partly queued group of context 5");
    end

    // let context 5 go and check every texel
    ctx_rd_ok[5] <= 1'b1;
    hold_rsp[5] = 1'b0;
    drain(what);
    if (fills_out - fills_before != 0) begin
      fail($sformatf("%0d slots released as fill, expected none", fills_out - fills_before));
    end
    in_rate  = 80;
    out_rate = 85;
    lat_min  = 20;
    lat_max  = 400;
  endtask

  task automatic test_be_aside();
    be_aside_run(1'b0, "be_aside");
  endtask

  task automatic test_be_aside_held();
    be_aside_run(1'b1, "be_aside_held");
  endtask

  // ------------------------------------------------------------------
  // rate counters: why the compare stage holds a display pass
  // ------------------------------------------------------------------

  typedef enum int {
    HOLD_NONE,
    HOLD_EMPTY,
    HOLD_QUEUE,
    HOLD_WAY,
    HOLD_MSHR,
    HOLD_CAP,
    HOLD_OTHER,
    HOLD_KINDS
  } hold_e;

  bit     perf_on = 1'b0;
  longint perf_cycles;
  longint perf_hold     [HOLD_KINDS];
  longint perf_ar_stall;
  longint perf_out_stall;
  longint perf_head_wait;
  longint perf_mshr_sum;
  int     perf_mshr_max;
  longint perf_mshr_rt;
  longint perf_mshr_be;
  longint perf_fills;
  int     perf_fill_lat  [$];
  longint mshr_alloc_at  [TC_MSHRS];
  int     perf_line_fills[longint unsigned];
  longint perf_read_lat;
  longint perf_reads;
  longint read_sent_at   [int];

  // classify each cycle of the compare stage
  function automatic hold_e hold_reason();
    bit way = 1'b0;
    bit offer = 1'b0;
    bit room = 1'b0;
    int ahead = 0;
    if (!u_dut.u_tags.valid_r) return HOLD_EMPTY;
    if (u_dut.u_tags.finish || u_dut.u_tags.park) return HOLD_NONE;
    if (!u_dut.u_tags.go) return HOLD_QUEUE;
    for (int b = 0; b < TC_BANKS; b++) begin
      if (u_dut.u_tags.want[b] && !u_dut.u_tags.hit[b] && !u_dut.u_tags.victim_found[b]) way = 1'b1;
      if (u_dut.u_tags.miss_ready[b] && !u_dut.u_tags.miss_go[b]) begin
        if (ahead >= int'(u_dut.mshr_offers)) offer = 1'b1;
        else room = 1'b1;
      end
      if (u_dut.u_tags.miss_ready[b]) ahead++;
    end
    if (way) return HOLD_WAY;
    if (offer) return HOLD_MSHR;
    if (room) return HOLD_CAP;
    return HOLD_OTHER;
  endfunction

  always @(posedge clk) begin
    if (rst_n && perf_on) begin
      int busy;
      int busy_be;
      busy = 0;
      busy_be = 0;
      perf_cycles++;
      perf_hold[hold_reason()]++;
      if (rd_req_valid && !rd_req_ready) perf_ar_stall++;
      if (out_valid && !out_ready) perf_out_stall++;
      if (!u_dut.pop[0] && !u_dut.pop[1] && (u_dut.head_valid[0] || u_dut.head_valid[1]))
        perf_head_wait++;
      for (int c = 0; c < NUM_CTX; c++) begin
        busy += int'(u_dut.mshr_count[c]);
        if (ctx_cfg[c].be_class) busy_be += int'(u_dut.mshr_count[c]);
      end
      perf_mshr_sum += busy;
      perf_mshr_rt += busy - busy_be;
      perf_mshr_be += busy_be;
      if (busy > perf_mshr_max) perf_mshr_max = busy;
    end
  end

  // time each fill from its MSHR to its line valid
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < slr_tcache_pkg::MSHR_GROUPS; g++) begin
        if (u_dut.u_mshr.taken[g]) mshr_alloc_at[u_dut.u_mshr.taken_mshr[g]] = cycle;
      end
      if (perf_on && u_dut.done_valid) begin
        longint unsigned key;
        key = {u_dut.u_mshr.info_r[u_dut.u_mshr.rsp_mshr].eye,
               u_dut.u_mshr.info_r[u_dut.u_mshr.rsp_mshr].layer,
               u_dut.u_mshr.info_r[u_dut.u_mshr.rsp_mshr].tx,
               u_dut.u_mshr.info_r[u_dut.u_mshr.rsp_mshr].ty};
        perf_fills++;
        perf_fill_lat.push_back(int'(cycle - mshr_alloc_at[u_dut.u_mshr.rsp_mshr]));
        if (perf_line_fills.exists(key)) perf_line_fills[key]++;
        else perf_line_fills[key] = 1;
      end
      if (rd_req_valid && rd_req_ready) read_sent_at[256*int'(rd_req.ctx)+int'(rd_req.tag)] = cycle;
      if (perf_on && rd_rsp_valid && rd_rsp_ready
          && read_sent_at.exists(256 * int'(rd_rsp.ctx) + int'(rd_rsp.tag))) begin
        perf_reads++;
        perf_read_lat += cycle - read_sent_at[256*int'(rd_rsp.ctx)+int'(rd_rsp.tag)];
      end
    end
  end

  // ------------------------------------------------------------------
  // refetch counters: how a refetched line left the cache
  // ------------------------------------------------------------------

  typedef enum int {
    LEFT_UNUSED,
    LEFT_AGED,
    LEFT_LRU,
    LEFT_OTHER,
    LEFT_KINDS
  } left_e;

  typedef struct {
    left_e rule;
    bit    by_be;
    bit    same_eye;
    bit    same_layer;
    int    row_pair;
  } evict_t;

  int     line_fill_pair [longint unsigned];
  int     line_touch_pair[longint unsigned];
  evict_t line_evict     [longint unsigned];
  bit     line_predicted [longint unsigned];
  longint refetch_rule   [LEFT_KINDS];
  longint refetch_be;
  longint refetch_other_eye;
  longint refetch_other_layer;
  longint refetch_gap    [4];
  longint refetch_since_fill[4];
  longint refetch_gap_rule[LEFT_KINDS][4];
  longint evict_rule     [LEFT_KINDS];

  function automatic longint unsigned line_key(logic [7:0] surface, logic plane,
                                               logic [slr_tcache_pkg::TX_W-1:0] tx,
                                               logic [slr_tcache_pkg::TY_W-1:0] ty);
    return {surface, plane, tx, ty};
  endfunction

  // note whether the last display use of each line predicted its reuse
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tags.valid_r && !u_dut.u_tags.park) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        if (u_dut.u_tags.commit[b]) begin
          slr_tcache_pkg::bank_req_t req;
          req = u_dut.u_tags.req_r[b];
          line_predicted[line_key(req.tag.surface, req.tag.plane, {req.tag.txh, 2'(b >> 2)},
                                  {req.tag.tyh, 2'(b)})] = req.reuse && !u_dut.u_tags.pass_r.slot.be;
        end
      end
    end
  end

  // follow every committed line of the compare stage
  always @(posedge clk) begin
    if (rst_n && perf_on && u_dut.u_tags.valid_r && !u_dut.u_tags.park) begin
      for (int b = 0; b < TC_BANKS; b++) begin
        if (u_dut.u_tags.commit[b]) begin
          slr_tcache_pkg::bank_req_t req;
          slr_tcache_pkg::line_tag_t old;
          longint unsigned key;
          longint unsigned old_key;
          int pair;
          int victim;
          req = u_dut.u_tags.req_r[b];
          pair = int'(u_dut.u_tags.pass_r.slot.y) / 2;
          key = line_key(req.tag.surface, req.tag.plane, {req.tag.txh, 2'(b >> 2)},
                         {req.tag.tyh, 2'(b)});

          // note the line a miss replaces
          if (u_dut.u_tags.miss_go[b]) begin
            victim = {req.set, tags_victim_way[b]};
            old = tags_row[b][int'(tags_victim_way[b])*slr_tcache_pkg::LINE_TAG_W
                                      +:slr_tcache_pkg::LINE_TAG_W];
            if (tags_state[b][victim] == slr_tcache_pkg::LINE_VALID) begin
              evict_t e;
              old_key = line_key(old.surface, old.plane, {old.txh, 2'(b >> 2)},
                                 {old.tyh, 2'(b)});
              e.rule = LEFT_UNUSED;
              if (tags_reuse[b][victim]) begin
                e.rule = LEFT_LRU;
              end else if (line_predicted.exists(old_key) && line_predicted[old_key]) begin
                e.rule = LEFT_AGED;
              end
              e.by_be = u_dut.u_tags.pass_r.slot.be;
              e.same_eye = (old.surface[0] == u_dut.u_tags.pass_r.slot.eye);
              e.same_layer = (old.surface[7:4] == req.tag.surface[7:4]);
              e.row_pair = pair;
              line_evict[old_key] = e;
              evict_rule[e.rule]++;
            end

            // classify a refetch of a line filled earlier in the run
            if (line_fill_pair.exists(key)) begin
              evict_t e;
              int gap;
              int since;
              if (line_evict.exists(key)) begin
                e = line_evict[key];
              end else begin
                e.rule = LEFT_OTHER;
                e.by_be = 1'b0;
                e.same_eye = 1'b1;
                e.same_layer = 1'b1;
              end
              gap = pair - line_touch_pair[key];
              since = pair - line_fill_pair[key];
              refetch_rule[e.rule]++;
              if (e.by_be) refetch_be++;
              if (!e.same_eye) refetch_other_eye++;
              if (!e.same_layer) refetch_other_layer++;
              refetch_gap[gap > 3 ? 3 : (gap < 0 ? 0 : gap)]++;
              refetch_gap_rule[e.rule][gap > 3 ? 3 : (gap < 0 ? 0 : gap)]++;
              refetch_since_fill[since > 3 ? 3 : (since < 0 ? 0 : since)]++;
              line_evict.delete(key);
            end
            line_fill_pair[key] = pair;
          end
          line_touch_pair[key] = pair;
        end
      end
    end
  end

  function automatic void refetch_report(string what);
    longint total = 0;
    foreach (refetch_rule[k]) total += refetch_rule[k];
    $display("[%0d] %s: %0d refetches, left as predicted unused %0d, aged out %0d, kept %0d, other %0d",
             cycle, what, total, refetch_rule[LEFT_UNUSED], refetch_rule[LEFT_AGED],
             refetch_rule[LEFT_LRU], refetch_rule[LEFT_OTHER]);
    $display("[%0d] %s: valid lines replaced, predicted unused %0d, aged out %0d, kept %0d",
             cycle, what, evict_rule[LEFT_UNUSED], evict_rule[LEFT_AGED], evict_rule[LEFT_LRU]);
    $display("[%0d] %s: refetches replaced by best effort %0d, by the other eye %0d, by the other layer %0d",
             cycle, what, refetch_be, refetch_other_eye, refetch_other_layer);
    $display("[%0d] %s: row pairs from last use to refetch 0: %0d, 1: %0d, 2: %0d, 3+: %0d",
             cycle, what, refetch_gap[0], refetch_gap[1], refetch_gap[2], refetch_gap[3]);
    $display("[%0d] %s: predicted-unused by gap 0: %0d, 1: %0d, 2: %0d, 3+: %0d", cycle, what,
             refetch_gap_rule[LEFT_UNUSED][0], refetch_gap_rule[LEFT_UNUSED][1],
             refetch_gap_rule[LEFT_UNUSED][2], refetch_gap_rule[LEFT_UNUSED][3]);
    $display("[%0d] %s: kept by gap 0: %0d, 1: %0d, 2: %0d, 3+: %0d", cycle, what,
             refetch_gap_rule[LEFT_LRU][0], refetch_gap_rule[LEFT_LRU][1],
             refetch_gap_rule[LEFT_LRU][2], refetch_gap_rule[LEFT_LRU][3]);
    $display("[%0d] %s: row pairs from fill to refetch 0: %0d, 1: %0d, 2: %0d, 3+: %0d",
             cycle, what, refetch_since_fill[0], refetch_since_fill[1], refetch_since_fill[2],
             refetch_since_fill[3]);
  endfunction

  function automatic void perf_clear();
    perf_cycles = 0;
    foreach (perf_hold[k]) perf_hold[k] = 0;
    perf_ar_stall = 0;
    perf_out_stall = 0;
    perf_head_wait = 0;
    perf_mshr_sum = 0;
    perf_mshr_max = 0;
    perf_mshr_rt = 0;
    perf_mshr_be = 0;
    perf_fills = 0;
    perf_fill_lat.delete();
    perf_line_fills.delete();
    perf_read_lat = 0;
    perf_reads = 0;
    line_fill_pair.delete();
    line_touch_pair.delete();
    line_evict.delete();
    foreach (refetch_rule[k]) refetch_rule[k] = 0;
    foreach (evict_rule[k]) evict_rule[k] = 0;
    foreach (refetch_gap[k]) refetch_gap[k] = 0;
    foreach (refetch_since_fill[k]) refetch_since_fill[k] = 0;
    foreach (refetch_gap_rule[k, g]) refetch_gap_rule[k][g] = 0;
    refetch_be = 0;
    refetch_other_eye = 0;
    refetch_other_layer = 0;
  endfunction

  // print the counters and return the mean fill latency
  function automatic real perf_report(string what);
    real mean = 0.0;
    int  p99 = 0;
    perf_fill_lat.sort();
    foreach (perf_fill_lat[k]) mean += real'(perf_fill_lat[k]);
    if (perf_fill_lat.size() != 0) begin
      mean = mean / real'(perf_fill_lat.size());
      p99 = perf_fill_lat[(perf_fill_lat.size() * 99) / 100];
    end
    $display("[%0d] %s: %0d cycles, compare stage passes %0d, empty %0d, queue %0d, way %0d",
             cycle, what, perf_cycles, perf_hold[HOLD_NONE], perf_hold[HOLD_EMPTY],
             perf_hold[HOLD_QUEUE], perf_hold[HOLD_WAY]);
    $display("[%0d] %s: held on MSHR %0d, cap %0d, other %0d, AR stall %0d, output stall %0d",
             cycle, what, perf_hold[HOLD_MSHR], perf_hold[HOLD_CAP], perf_hold[HOLD_OTHER],
             perf_ar_stall, perf_out_stall);
    $display("[%0d] %s: fills in flight mean %.1f max %0d (display %.1f, best effort %.1f)",
             cycle, what, real'(perf_mshr_sum) / real'(perf_cycles), perf_mshr_max,
             real'(perf_mshr_rt) / real'(perf_cycles), real'(perf_mshr_be) / real'(perf_cycles));
    $display("[%0d] %s: %0d fills, %.3f per clock, effective fill latency mean %.0f p99 %0d",
             cycle, what, perf_fills, real'(perf_fills) / real'(perf_cycles), mean, p99);
    $display("[%0d] %s: display queue heads waiting on lines %0d cycles", cycle, what,
             perf_head_wait);
    $display("[%0d] %s: %0d distinct lines filled, %.2f fills per line, read latency mean %.0f",
             cycle, what, perf_line_fills.size(),
             real'(perf_fills) / real'(perf_line_fills.size()),
             real'(perf_read_lat) / real'(perf_reads));
    return mean;
  endfunction

  // ------------------------------------------------------------------
  // victim check: an own model of ages and predictions picks every victim
  // ------------------------------------------------------------------

  bit     victim_on = 1'b0;
  longint victim_checked;
  longint victim_kept;
  longint victim_touch   [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  bit     victim_mark    [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  bit     victim_eye     [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  bit     victim_be      [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  int     victim_pair    [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  int     victim_epoch   [TC_BANKS][slr_tcache_pkg::BANK_LINES];
  int     victim_eye_pair[NUM_EYES];
  int     victim_eye_epoch[NUM_EYES];
  longint victim_stamp;

  // start from the reset order, in which the highest way is the oldest
  function automatic void victim_clear();
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int l = 0; l < slr_tcache_pkg::BANK_LINES; l++) begin
        victim_touch[b][l] = longint'(-1 - (l % TC_WAYS));
        victim_mark[b][l] = 1'b0;
        victim_eye[b][l] = 1'b0;
        victim_be[b][l] = 1'b0;
        victim_pair[b][l] = 0;
        victim_epoch[b][l] = 0;
      end
    end
    foreach (victim_eye_pair[e]) begin
      victim_eye_pair[e] = -2;
      victim_eye_epoch[e] = 0;
    end
    victim_stamp = 0;
    victim_checked = 0;
    victim_kept = 0;
  endfunction

  // A display line is predicted while its eye is on the row pair of its
  // last use or the next one, reached one row pair at a time.
  function automatic bit victim_marked(int b, int l);
    int e = int'(victim_eye[b][l]);
    if (!victim_mark[b][l]) return 1'b0;
    if (victim_be[b][l]) return 1'b1;
    return (victim_epoch[b][l] == victim_eye_epoch[e])
        && (victim_eye_pair[e] - victim_pair[b][l] <= 1);
  endfunction

  // Rank a way for replacement, higher first: invalid, unpredicted and
  // predicted best-effort lines oldest first, then predicted display lines
  // newest first, the pass's own eye ahead of the other.
  function automatic longint victim_rank(int b, int l, bit eye, bit rt);
    longint age_order = longint'(1) << 40;
    if (tags_state[b][l] == slr_tcache_pkg::LINE_INVALID)
      return 5 * (age_order * 2) - victim_touch[b][l];
    if (!victim_marked(b, l)) return 4 * (age_order * 2) - victim_touch[b][l];
    if (victim_be[b][l]) return 3 * (age_order * 2) - victim_touch[b][l];
    if (rt && (victim_eye[b][l] == eye)) return 2 * (age_order * 2) + victim_touch[b][l];
    return 1 * (age_order * 2) + victim_touch[b][l];
  endfunction

  always @(posedge clk) begin
    slr_tcache_pkg::qentry_t pass;
    int     c;
    bit     rt;
    int     pair;
    int     e;
    int     set;
    int     l;
    int     best;
    longint best_rank;
    longint rank;
    bit     kept;

    if (!rst_n) begin
      victim_clear();
    end else if (u_dut.u_tags.valid_r) begin
      pass = u_dut.u_tags.pass_r;
      c = int'(pass.slot.ctx);
      rt = !pass.slot.be;
      pair = int'(pass.slot.y) / 2;
      e = int'(pass.slot.eye);

      // pick the victim of every bank that misses
      for (int b = 0; b < TC_BANKS; b++) begin
        if (victim_on && u_dut.u_tags.want[b] && !u_dut.u_tags.hit[b]) begin
          set = int'(u_dut.u_tags.req_r[b].set);
          best = -1;
          best_rank = 0;
          for (int w = 0; w < TC_WAYS; w++) begin
            l = set * TC_WAYS + w;
            if (ctx_cfg[c].way_mask[w]
                && tags_state[b][l] != slr_tcache_pkg::LINE_PENDING
                && tags_pins[b][l] == 0) begin
              rank = victim_rank(b, l, pass.slot.eye, rt);
              if (best < 0 || rank > best_rank) begin
                best = w;
                best_rank = rank;
              end
            end
          end
          if ((best >= 0) != u_dut.u_tags.victim_found[b]) begin
            fail($sformatf("bank %0d set %0d: victim found %0b, model %0b", b, set,
                           u_dut.u_tags.victim_found[b], best >= 0));
          end else if (best >= 0 && int'(tags_victim_way[b]) != best) begin
            fail($sformatf("bank %0d set %0d: victim way %0d, model way %0d", b, set,
                           tags_victim_way[b], best));
          end else if (best >= 0) begin
            victim_checked++;
            if (best_rank < 4 * (longint'(1) << 41)) victim_kept++;
          end
        end
      end

      // move the eye after the victims, which still see the old row pair
      if (rt && !pass.slot.bg && pair != victim_eye_pair[e]) begin
        if (pair != victim_eye_pair[e] + 1) victim_eye_epoch[e]++;
        victim_eye_pair[e] = pair;
        for (int b = 0; b < TC_BANKS; b++) begin
          for (int k = 0; k < slr_tcache_pkg::BANK_LINES; k++) begin
            if (victim_eye[b][k] == pass.slot.eye && !victim_be[b][k]) begin
              victim_epoch[b][k] = victim_marked(b, k) ? victim_eye_epoch[e] : -1;
            end
          end
        end
      end

      // note the uses of this cycle, where a parked pass only ages its ways
      for (int b = 0; b < TC_BANKS; b++) begin
        if (u_dut.u_tags.commit[b]) begin
          victim_stamp++;
          victim_touch[b][int'(u_dut.u_tags.commit_line[b])] = victim_stamp;
        end
        if (u_dut.u_tags.commit[b] && !u_dut.u_tags.park) begin
          l = int'(u_dut.u_tags.commit_line[b]);
          kept = rt && victim_marked(b, l) && !victim_be[b][l]
              && (victim_eye[b][l] == pass.slot.eye) && (victim_pair[b][l] == pair);
          victim_mark[b][l] = u_dut.u_tags.req_r[b].reuse || kept;
          victim_eye[b][l] = pass.slot.eye;
          victim_be[b][l] = pass.slot.be;
          victim_pair[b][l] = pair;
          victim_epoch[b][l] = victim_eye_epoch[e];
        end
      end
    end
  end

  // bind a layer without writing its texels, which read as zero
  task automatic bind_blank(int eye, int layer, int c, longint unsigned base, int pitch, int w,
                            int h, int surface);
    bind_t  b = '0;
    plane_t p;
    b.enable = 1'b1;
    b.fmt = FMT_RGB10A2;
    b.base = ADDR_W'(base);
    b.pitch = PITCH_W'(pitch);
    b.width = LSIZE_W'(w);
    b.height = LSIZE_W'(h);
    b.surface = 8'(surface);
    bind_cfg[eye][0][layer] = b;
    bind_cfg[eye][1][layer] = b;
    p.base = base;
    p.pitch = pitch;
    p.width = w;
    p.height = h;
    p.bytes = 4;
    p.ctx = c;
    planes.push_back(p);
  endtask

  // Display rows that the quad layer crosses: both eyes, an RGB10A2 eye
  // buffer at 1.14 texels per pixel each way and a quad over the middle half
  // of the row, both turned 10 degrees, on in-order IDs at 150 to 400 cycles.
  localparam int RATE_WIDTH = 2160;
  localparam int RATE_ROW_PAIRS = 10;
  localparam real PANEL_PIX_PER_CLK = 2.59;

  int run_index = 0;
  int rate_base = 0;

  task automatic rate_run(int share, bit by_age, int row_pairs, string what,
                          output real slot_rate, output real fill_lat, output real fills_per_clk);
    int     groups = RATE_WIDTH / GROUP_WIDTH;
    longint start;
    int     first_out;
    int     slots = 0;
    id_share = share;
    id_by_age = by_age;
    lat_min = 150;
    lat_max = 400;
    in_rate = 100;
    out_rate = 100;
    req_rate = 100;
    rsp_rate = 100;
    for (int rp = 0; rp < row_pairs; rp++) begin
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        for (int g = 0; g < groups; g++) begin
          int     x = GROUP_WIDTH * g;
          int     y = 600 + 2 * rp + 64 * run_index;
          longint px = 2 * x + 1;
          longint py = 2 * y + 1;
          bit     quad = (x >= RATE_WIDTH / 4) && (x < 3 * RATE_WIDTH / 4);
          // base: 1.14 texels per pixel, turned 10 degrees about the panel centre
          longint bu = 200 * 256 + (px * 287 - (py - 2160) * 51) / 2;
          longint bv = 500 * 256 + ((px - 2160) * 51 + py * 287) / 2;
          longint qu = 80 * 256 + ((px - RATE_WIDTH / 2) * 252 - (py - 1300) * 44) / 2;
          longint qv = 300 * 256 + ((px - RATE_WIDTH / 2) * 44 + (py - 1300) * 252) / 2;
          stim.push_back(make_group(eye, 1'b0, 1, 0, 0, x, y, 1'b1, !quad, bu, bv, 287, 51, -51,
                                    287, '1));
          if (quad) begin
            stim.push_back(make_group(eye, 1'b0, 2, 1, 0, x, y, 1'b0, 1'b1, qu, qv, 252, 44, -44,
                                      252, '1));
            stim[$].slot.bind_bank = stim[$-1].slot.bind_bank;
          end
          slots += quad ? 2 : 1;
        end
      end
    end
    run_index++;
    while (slots_out == 0 || out_stream[0] + out_stream[1] < rate_base + slots / 20) @(posedge clk);
    perf_clear();
    perf_on = 1'b1;
    start = cycle;
    first_out = out_stream[0] + out_stream[1];
    while (out_stream[0] + out_stream[1] < rate_base + slots - slots / 20) @(posedge clk);
    perf_on = 1'b0;
    slot_rate = real'(out_stream[0] + out_stream[1] - first_out) / real'(cycle - start);
    fills_per_clk = real'(perf_fills) / real'(perf_cycles);
    $display("[%0d] %s: %.3f display slots per clock", cycle, what, slot_rate);
    fill_lat = perf_report(what);
    refetch_report(what);
    drain(what);
    rate_base = out_stream[0] + out_stream[1];
  endtask

  task automatic test_rate();
    real rate_count;
    real rate_age;
    real lat;
    real fills;
    real need_slots;
    open_ctx(1, 1'b0, 8'hff, 128);
    open_ctx(2, 1'b0, 8'hff, 128);
    for (int e = 0; e < NUM_EYES; e++) begin
      bind_blank(e, 0, 1, 40'hF0_0000_0000 + 40'h1000_0000 * e, 9920, 2464, 2464, 8'h80 + e);
      bind_blank(e, 1, 2, 40'hF8_0000_0000 + 40'h1000_0000 * e, 4416, 1104, 1104, 8'h90 + e);
    end

    victim_on = 1'b1;

    // Half the groups of a row carry the quad, so a group costs 1.5 slots.
    need_slots = PANEL_PIX_PER_CLK / real'(GROUP_PIX) * 1.5;
    $display("[%0d] rate: the display needs %.3f slots per clock in these rows", cycle,
             need_slots);

    rate_run(4, 1'b0, RATE_ROW_PAIRS, "two contexts, least loaded ID", rate_count, lat, fills);
    $display("[%0d] rate: %.3f fills per clock at %.0f cycles need %.0f fills in flight", cycle,
             fills, lat, fills * lat);
    rate_run(4, 1'b1, RATE_ROW_PAIRS, "two contexts, ID idle longest", rate_age, lat, fills);
    $display("[%0d] rate: %.3f fills per clock at %.0f cycles need %.0f fills in flight", cycle,
             fills, lat, fills * lat);
    if (rate_count < need_slots) begin
      fail($sformatf("display rate %.3f slots per clock, below the %.3f the rows need",
                     rate_count, need_slots));
    end
    victim_report("rate", 1'b1);
  endtask

  // print the victim check and fail if it saw no replacement of a kept line
  function automatic void victim_report(string what, bit need_kept);
    $display("[%0d] %s: %0d victims checked against the model, %0d of them predicted lines",
             cycle, what, victim_checked, victim_kept);
    if (victim_checked == 0) fail("no victim was checked");
    if (need_kept && victim_kept == 0) fail("no predicted line was replaced");
  endfunction

  // The rows of the rate test under the reference way masks, eye buffers in
  // ways 0 to 4 and quads in ways 5 to 7, then a jump to rows further down
  // that drops every prediction, with each victim checked against the model.
  task automatic test_victim();
    real rate;
    real lat;
    real fills;
    open_ctx(1, 1'b0, 8'h1f, 112);
    open_ctx(2, 1'b0, 8'he0, 48);
    for (int e = 0; e < NUM_EYES; e++) begin
      bind_blank(e, 0, 1, 40'hF0_0000_0000 + 40'h1000_0000 * e, 9920, 2464, 2464, 8'h80 + e);
      bind_blank(e, 1, 2, 40'hF8_0000_0000 + 40'h1000_0000 * e, 4416, 1104, 1104, 8'h90 + e);
    end
    victim_on = 1'b1;
    rate_run(4, 1'b0, 4, "reference masks", rate, lat, fills);
    rate_run(4, 1'b0, 3, "reference masks, rows further down", rate, lat, fills);
    victim_report("victim", 1'b1);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tcache_basic";
    debug = $test$plusargs("debug");
    $display("[0] %s: start", test_name);
    cycle = 0;
    last_out_cycle = 0;
    errors = 0;
    in_rate = 80;
    out_rate = 85;
    req_rate = 80;
    rsp_rate = 90;
    lat_min = 20;
    lat_max = 400;
    in_quad = 0;
    cur_stream = 0;
    hold_in_reset = 0;
    toggle_rd_ok = 0;
    reset_cycles = 0;
    foreach (hold_rsp[c]) hold_rsp[c] = 1'b0;
    id_share = 0;
    id_by_age = 1'b0;
    foreach (lead_fill_ok[c]) lead_fill_ok[c] = 1'b0;
    lead_low = '0;
    ctx_limited = '0;
    ctx_bucket_held = '0;
    sweep_valid = 1'b0;
    sweep_key = '0;
    sweep_dones = 0;
    foreach (out_stream[q]) out_stream[q] = 0;
    glb = '0;
    glb.be_mshr_max = 8'd64;
    bind_cfg = '0;
    ctx_cfg = '0;
    for (int c = 0; c < NUM_CTX; c++) open_ctx(c, 1'b0, 8'hff, 32);
    ctx_rd_ok = '1;
    ctx_halted = '0;
    ctx_clear = '0;
    in_data = '0;
    rd_rsp = '0;
    clear();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "tcache_basic": test_basic();
      "tcache_straddle": test_straddle();
      "tcache_oddheight": test_oddheight();
      "tcache_ctx": test_ctx();
      "tcache_yuv": test_yuv();
      "tcache_twoeye": test_twoeye();
      "tcache_be": test_be();
      "tcache_protocol": test_protocol();
      "tcache_becap": test_becap();
      "tcache_quadlock": test_quadlock();
      "tcache_retry": test_retry();
      "tcache_leadfill": test_leadfill();
      "tcache_held_miss": test_held_miss();
      "tcache_sweep": test_sweep();
      "tcache_mshr_reserve": test_mshr_reserve();
      "tcache_pins": test_pins();
      "tcache_bequad": test_bequad();
      "tcache_group": test_group();
      "tcache_group8": test_group8();
      "tcache_begroup": test_begroup();
      "tcache_begroup_end": test_begroup_end();
      "tcache_retry_full": test_retry_full();
      "tcache_rate": test_rate();
      "tcache_victim": test_victim();
      "tcache_eye_hold": test_eye_hold();
      "tcache_rt_way_wait": test_rt_way_wait();
      "tcache_be_pin_cycle": test_be_pin_cycle();
      "tcache_be_display_pins": test_be_display_pins();
      "tcache_be_disjoint": test_be_disjoint();
      "tcache_be_aside": test_be_aside();
      "tcache_be_aside_held": test_be_aside_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("[%0d] %s: %0d slots out, %0d released as fill, %0d texels checked, %0d reads", cycle,
             test_name, slots_out, fills_out, texels_checked, reads);
    if (slots_out == 0 || texels_checked == 0) fail("nothing was checked");
    if (errors == 0 && target_misses.size() == 0) begin
      $display("TEST PASSED %s", test_name);
    end else if (errors == 0) begin
      $display("TEST MISSED %s: %s", test_name, slr_tb_miss_pkg::tag_list(target_misses));
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
