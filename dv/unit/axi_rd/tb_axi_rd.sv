// AXI read master unit test

module tb_axi_rd;

  import slr_pkg::*;

  localparam int NUM_CLIENTS = 3;
  localparam int CYCLES_PER_US = 20;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RATE_CTX = 5;
  localparam int RATE_BYTES = 160;
  localparam int RATE_DEPTH = 512;
  localparam longint unsigned ADDR_BASE = 40'h10_0000_0000;
  localparam int QUEUE_READS = 259;
  localparam int ISO_WAIT_MAX = 16;

  // one request as the testbench expects it to come back
  typedef struct {
    int              ctx;
    int              client;
    int              tag;
    longint unsigned addr;
    int              len;
    bit              issued;
    int              id;
    int              beats;
    bit [1:0]        resp;
  } read_t;

  // one burst waiting in the memory model
  typedef struct {
    int              key;
    longint unsigned addr;
    int              len;
    int              ctx;
    longint          due;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  glb_cfg_t               glb;
  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  logic [NUM_CTX-1:0]     ctx_halted;
  logic [2:0]             req_valid;
  logic [2:0]             req_ready;
  rd_req_t [2:0]          req;
  logic [2:0]             rsp_valid;
  logic [2:0]             rsp_ready;
  rd_rsp_t                rsp;
  logic                   arvalid;
  logic                   arready;
  logic [ADDR_W-1:0]      araddr;
  logic [AXI_ID_W-1:0]    arid;
  logic [7:0]             arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic [2:0]             arprot;
  logic [3:0]             arcache;
  logic [SID_W-1:0]       aruser;
  logic                   rvalid;
  logic                   rready;
  logic [AXI_DATA_W-1:0]  rdata;
  logic [AXI_ID_W-1:0]    rid;
  logic [1:0]             rresp;
  logic                   rlast;
  logic [NUM_CTX-1:0]     ctx_rd_ok;
  logic [NUM_CTX-1:0]     ctx_busy;
  logic [NUM_CTX-1:0]     ctx_progress;
  logic [NUM_CTX-1:0]     ctx_limited;
  logic [NUM_CTX-1:0]     ctx_held;
  logic [NUM_CTX-1:0]     ctx_bucket_held;
  logic                   err_valid;
  bus_err_t               err;
  logic                   idle;

  slr_axi_rd u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_glb         (glb),
    .i_ctx_cfg     (ctx_cfg),
    .i_ctx_halted  (ctx_halted),
    .i_req_valid   (req_valid),
    .o_req_ready   (req_ready),
    .i_req         (req),
    .o_rsp_valid   (rsp_valid),
    .i_rsp_ready   (rsp_ready),
    .o_rsp         (rsp),
    .o_arvalid     (arvalid),
    .i_arready     (arready),
    .o_araddr      (araddr),
    .o_arid        (arid),
    .o_arlen       (arlen),
    .o_arsize      (arsize),
    .o_arburst     (arburst),
    .o_arprot      (arprot),
    .o_arcache     (arcache),
    .o_aruser      (aruser),
    .i_rvalid      (rvalid),
    .o_rready      (rready),
    .i_rdata       (rdata),
    .i_rid         (rid),
    .i_rresp       (rresp),
    .i_rlast       (rlast),
    .o_ctx_rd_ok   (ctx_rd_ok),
    .o_ctx_busy    (ctx_busy),
    .o_ctx_progress(ctx_progress),
    .o_ctx_limited (ctx_limited),
    .o_ctx_held    (ctx_held),
    .o_ctx_bucket_held(ctx_bucket_held),
    .o_err_valid   (err_valid),
    .o_err         (err),
    .o_idle        (idle)
  );

  always #1 clk = ~clk;

  // testbench state
  longint cycle = 0;
  int     errors = 0;
  read_t  reads[int];
  burst_t id_q[16][$];
  int     id_out_cnt[16];
  int     id_out_ctx[16];
  int     ctx_out[NUM_CTX];
  int     ctx_done[NUM_CTX];
  int     ctx_progress_seen[NUM_CTX];
  bus_err_t err_expected[$];
  int     errors_reported = 0;
  int     next_tag[NUM_CLIENTS];
  bit     client_on[NUM_CLIENTS];
  int     client_ctx_mask[NUM_CLIENTS];
  int     valid_pct = 60;
  int     arready_pct = 70;
  int     rsp_ready_pct = 80;
  int     lat_min = 4;
  int     lat_max = 60;
  int     stall_ctx = -1;
  int     max_len = 3;
  bit     hold_ar = 1'b0;
  int     ar_order[$];
  longint rate_bytes = 0;
  bit     rate_window = 1'b0;
  bit     polite = 1'b0;
  bit     req_taken[NUM_CLIENTS];
  bit     r_taken = 1'b0;
  bit     inject = 1'b0;
  bit     ar_new = 1'b1;
  int     least_loaded_checks = 0;
  int     share_bound_checks = 0;
  int     over_share_checks = 0;
  int     kept_choices = 0;
  int     lend_issues[NUM_CTX] = '{default: 0};
  int     ctx_taken[NUM_CTX];
  int     share_changes = 0;
  int     client_pct[NUM_CLIENTS] = '{-1, -1, -1};
  int     skew_client = -1;
  int     skew_ctx = -1;
  int     skew_pct = 100;
  bit     iso_window = 1'b0;
  longint win_bytes[NUM_CTX];
  int     hold_cycles[NUM_CLIENTS];
  int     iso_wait_max = 0;
  int     iso_wait_ctx = -1;
  longint limited_cycles[NUM_CTX];
  bit     id_window = 1'b0;
  bit     id_full_prev = 1'b0;
  longint id_full_cycles = 0;
  longint id_full_missed = 0;
  longint id_full_held = 0;
  longint held_not_limited = 0;
  longint held_cycles[NUM_CTX];
  longint bucket_cycles[NUM_CTX];
  longint bucket_not_held = 0;
  longint bucket_no_rate = 0;
  longint cap_only_cycles = 0;
  bit     rate_zero_hist[3][NUM_CTX];
  int     r_in_slice = 0;
  int     stall_id = -1;

  // the master's ID lists and shares, rebuilt from its ports
  typedef int ctx_int_t[NUM_CTX];
  typedef bit ctx_bit_t[NUM_CTX];
  int       ex_cnt[16];
  int       ex_ctx[16];
  int       cur_cnt[16];
  int       cur_ctx[16];
  int       prev_cnt[16];
  int       prev_ctx[16];
  int       prev2_cnt[16];
  int       prev2_ctx[16];
  int       out_now[NUM_CTX];
  ctx_int_t demand_hist[5];
  ctx_bit_t starved_hist[2];
  ctx_int_t share_hist[3];

  // lendable ID sums over a measuring window
  bit       split_window = 1'b0;
  longint   split_cycles = 0;
  longint   held_sum[NUM_CTX];
  longint   demand_sum[NUM_CTX];
  int       held_min[NUM_CTX];

  // wait of a newly active context for its first lendable ID
  int       ctx_id_issues[NUM_CTX][16];
  longint   share_drop_cycle[NUM_CTX];
  bit       first_lend_on = 1'b0;
  longint   active_since[NUM_CTX];
  longint   first_lend_wait[NUM_CTX];

  // memory model burst in progress
  bit     burst_on = 1'b0;
  burst_t burst;
  int     burst_id;
  int     burst_beat;

  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  function automatic int key_of(int client, int tag);
    return client * 256 + tag;
  endfunction

  // the address names its context, client and tag
  function automatic longint unsigned addr_of(int ctx, int client, int tag);
    return ADDR_BASE | (longint'(ctx) << 24) | (longint'(client) << 20) | (longint'(tag) << 12);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] data_of(longint unsigned addr);
    logic [AXI_DATA_W-1:0] d;
    for (int w = 0; w < 8; w++) begin
      d[32*w+:32] = addr[31:0] ^ (32'h9e37_79b9 * (w + 1)) ^ {8'(addr >> 32), 24'h0};
    end
    return d;
  endfunction

  function automatic bit is_rt(int ctx);
    return !ctx_cfg[ctx].be_class;
  endfunction

  // lendable IDs with reads of a context out
  function automatic int lend_held_of(int ctx);
    int held = 0;
    for (int i = 8; i < 16; i++) begin
      if (id_out_cnt[i] != 0 && id_out_ctx[i] == ctx) held++;
    end
    return held;
  endfunction

  function automatic int held_in(const ref int cnt[16], const ref int owner[16], input int ctx);
    int held = 0;
    for (int i = 8; i < 16; i++) begin
      if (cnt[i] != 0 && owner[i] == ctx) held++;
    end
    return held;
  endfunction

  // Shares by the rule: one lendable ID for each active real-time context,
  // the spare ones in proportion to demand, rounded down, and what rounding
  // leaves to the context of largest demand (the lowest one on a tie).
  function automatic void rule_shares(input ctx_int_t demand, output ctx_int_t share);
    int active = 0;
    int total = 0;
    int top = 0;
    int spare;
    int extra_sum = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (demand[c] > 0) active++;
      total += demand[c];
      if (demand[c] > demand[top]) top = c;
    end
    spare = (active >= 8) ? 0 : 8 - active;
    for (int c = 0; c < NUM_CTX; c++) begin
      share[c] = 0;
      if (demand[c] > 0) begin
        share[c] = 1 + spare * demand[c] / total;
        extra_sum += spare * demand[c] / total;
      end
    end
    if (active > 0) share[top] += spare - extra_sum;
  endfunction

  // while a context is starved no other share rises
  function automatic void next_shares(input ctx_int_t now, input ctx_int_t calc,
                                      input ctx_bit_t starved, output ctx_int_t next);
    bit any = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) any |= starved[c];
    for (int c = 0; c < NUM_CTX; c++) begin
      next[c] = calc[c];
      if (any && !starved[c] && now[c] < calc[c]) next[c] = now[c];
    end
  endfunction

  // every ID that a real-time context may send on is full, within its share
  function automatic bit ids_full_of(int ctx);
    int share;
    int held;
    int kept;
    if (cur_cnt[ctx] < 64) return 1'b0;
    share = share_hist[1][ctx];
    held = held_in(cur_cnt, cur_ctx, ctx);
    kept = 0;
    for (int i = 8; i < 16; i++) begin
      bit keep;
      keep = 1'b0;
      if (prev_cnt[i] != 0 && prev_ctx[i] == ctx) begin
        keep = kept < share;
        kept++;
      end
      if (cur_cnt[i] == 0 && held < share) return 1'b0;
      if (cur_cnt[i] != 0 && cur_ctx[i] == ctx && (held <= share || keep) && cur_cnt[i] < 64) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_model();
    for (int i = 0; i < 16; i++) begin
      ex_cnt[i] = 0;
      ex_ctx[i] = 0;
      cur_cnt[i] = 0;
      cur_ctx[i] = 0;
      prev_cnt[i] = 0;
      prev_ctx[i] = 0;
      prev2_cnt[i] = 0;
      prev2_ctx[i] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      out_now[c] = 0;
      for (int k = 0; k < 5; k++) demand_hist[k][c] = 0;
      for (int k = 0; k < 2; k++) starved_hist[k][c] = 1'b0;
      for (int k = 0; k < 3; k++) share_hist[k][c] = 0;
      share_drop_cycle[c] = 0;
    end
  endfunction

  // Demand of a cycle sets the shares five cycles later. A starved context
  // of a cycle holds the other shares from rising two cycles later.
  function automatic void step_model();
    ctx_int_t demand;
    ctx_bit_t starved;
    ctx_int_t calc;
    ctx_int_t next;
    for (int c = 0; c < NUM_CTX; c++) begin
      bit rt_open;
      rt_open = ctx_cfg[c].open && is_rt(c);
      demand[c] = rt_open ? ctx_taken[c] : 0;
      starved[c] = rt_open && (ctx_taken[c] - out_now[c] > 0)
                   && held_in(cur_cnt, cur_ctx, c) == 0 && cur_cnt[c] != 0;
    end
    for (int k = 4; k >= 1; k--) demand_hist[k] = demand_hist[k-1];
    demand_hist[0] = demand;
    starved_hist[1] = starved_hist[0];
    starved_hist[0] = starved;
    rule_shares(demand_hist[4], calc);
    next_shares(share_hist[0], calc, starved_hist[1], next);
    share_hist[2] = share_hist[1];
    share_hist[1] = share_hist[0];
    share_hist[0] = next;
    if (share_hist[0] != share_hist[1]) share_changes++;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (share_hist[0][c] < share_hist[1][c]) share_drop_cycle[c] = cycle;
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      if (first_lend_on && active_since[c] < 0 && demand[c] > 0) active_since[c] = cycle;
    end

    // sum the lendable IDs held and the demand of each context
    if (split_window) begin
      split_cycles++;
      for (int c = 0; c < NUM_CTX; c++) begin
        int held;
        held = held_in(cur_cnt, cur_ctx, c);
        held_sum[c] += held;
        demand_sum[c] += demand[c];
        if (held < held_min[c]) held_min[c] = held;
      end
    end
  endfunction

  // configuration: contexts 0 to 3 real-time, 4 to 7 best-effort
  task automatic configure();
    glb = '0;
    glb.cycles_per_us = 12'(CYCLES_PER_US);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c] = '0;
      ctx_cfg[c].open = 1'b1;
      ctx_cfg[c].be_class = (c >= 4);
      ctx_cfg[c].sid = 8'(8'h40 + c * 7);
      ctx_cfg[c].prot = 3'(c % 8);
      ctx_cfg[c].out_cap = 8'(3 + 2 * c);
      ctx_cfg[c].rate = '0;
      ctx_cfg[c].depth = '0;
    end
    ctx_cfg[RATE_CTX].rate = 16'(RATE_BYTES);
    ctx_cfg[RATE_CTX].depth = 16'(RATE_DEPTH);
    ctx_halted = '0;
    slr_tb_mem_pkg::clear();
    // context 6, client 0 tags 0x40 to 0x4f answer SLVERR
    slr_tb_mem_pkg::add_err_range(addr_of(6, 0, 8'h40), addr_of(6, 0, 8'h4f) + 4095, 2'b10);
    // context 2, client 1 tags 0x80 to 0x87 answer DECERR
    slr_tb_mem_pkg::add_err_range(addr_of(2, 1, 8'h80), addr_of(2, 1, 8'h87) + 4095, 2'b11);
  endtask

  // client drivers
  always @(negedge clk) begin
    logic [2:0] valid_now;
    valid_now = req_valid;
    for (int k = 0; k < NUM_CLIENTS; k++) begin
      if (req_taken[k]) begin
        valid_now[k] = 1'b0;
        req_taken[k] = 1'b0;
      end
    end
    req_valid <= valid_now;
    if (!rst_n) begin
      req_taken = '{default: 1'b0};
      if (inject) begin
        // a request waiting for the first cycle after reset
        req_valid <= 3'b001;
        req[0].addr <= addr_of(1, 0, 200);
        req[0].len <= 4'd1;
        req[0].ctx <= 3'd1;
        req[0].rt <= 1'b1;
        req[0].tag <= 8'd200;
      end else begin
        req_valid <= '0;
        req <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        if (!valid_now[k] && client_on[k]
            && ($urandom % 100) < ((client_pct[k] >= 0) ? client_pct[k] : valid_pct)) begin
          int ctx;
          int tag;
          int len;
          int tries;
          ctx = $urandom % NUM_CTX;
          tries = 0;
          while ((!client_ctx_mask[k][ctx] || (polite && !ctx_rd_ok[ctx])
                  || (k == skew_client && ctx == skew_ctx && ($urandom % 100) >= skew_pct))
                 && tries < 64) begin
            ctx = $urandom % NUM_CTX;
            tries++;
          end
          tag = next_tag[k];
          tries = 0;
          while (reads.exists(key_of(k, tag)) && tries < 256) begin
            tag = (tag + 1) % 256;
            tries++;
          end
          if (client_ctx_mask[k][ctx] && !(polite && !ctx_rd_ok[ctx])
              && !reads.exists(key_of(k, tag))) begin
            read_t r;
            next_tag[k] = (tag + 1) % 256;
            len = $urandom % (max_len + 1);
            r.ctx = ctx;
            r.client = k;
            r.tag = tag;
            r.addr = addr_of(ctx, k, tag);
            r.len = len;
            r.issued = 1'b0;
            r.beats = 0;
            r.resp = slr_tb_mem_pkg::resp_of(r.addr);
            reads[key_of(k, tag)] = r;
            req_valid[k] <= 1'b1;
            req[k].addr <= r.addr;
            req[k].len <= 4'(len);
            req[k].ctx <= 3'(ctx);
            req[k].rt <= is_rt(ctx);
            req[k].tag <= 8'(tag);
          end
        end
      end
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        rsp_ready[k] <= ($urandom % 100) < rsp_ready_pct;
      end
      arready <= !hold_ar && (($urandom % 100) < arready_pct);
    end
  end

  // memory model R channel
  always @(negedge clk) begin
    logic rvalid_now;
    rvalid_now = rvalid && !r_taken;
    r_taken = 1'b0;
    rvalid <= rvalid_now;
    if (!rst_n) begin
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
    end else if (!rvalid_now) begin
      if (!burst_on) begin
        int cand[$];
        cand.delete();
        for (int i = 0; i < 16; i++) begin
          if (id_q[i].size() > 0 && id_q[i][0].due <= cycle && id_q[i][0].ctx != stall_ctx
              && i != stall_id) begin
            cand.push_back(i);
          end
        end
        if (cand.size() > 0) begin
          burst_id = cand[$urandom % cand.size()];
          burst = id_q[burst_id][0];
          burst_beat = 0;
          burst_on = 1'b1;
          if ($test$plusargs("trace")) $display("[%0d] start id %0d addr %h q %0d", cycle, burst_id, burst.addr, id_q[burst_id].size());
        end
      end
      if (burst_on && ($urandom % 100) < 85) begin
        longint unsigned a;
        a = burst.addr + 32 * burst_beat;
        rvalid <= 1'b1;
        rid <= 4'(burst_id);
        rdata <= data_of(a);
        rresp <= slr_tb_mem_pkg::resp_of(burst.addr);
        rlast <= (burst_beat == burst.len);
      end
    end
  end

  // monitor and checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (arvalid || rready || req_ready != '0 || rsp_valid != '0) begin
        fail("a handshake signal is high in reset");
      end
      clear_model();
    end else begin
      // rebuild the ID lists of this cycle, with the read loaded at the last edge
      for (int i = 0; i < 16; i++) begin
        prev2_cnt[i] = prev_cnt[i];
        prev2_ctx[i] = prev_ctx[i];
        prev_cnt[i] = cur_cnt[i];
        prev_ctx[i] = cur_ctx[i];
      end
      if (arvalid && ar_new) begin
        ex_cnt[arid]++;
        ex_ctx[arid] = int'(araddr[26:24]);
        out_now[int'(araddr[26:24])]++;
      end
      for (int i = 0; i < 16; i++) begin
        cur_cnt[i] = ex_cnt[i];
        cur_ctx[i] = ex_ctx[i];
      end
      step_model();
      // request handshakes
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        if (req_valid[k] && req_ready[k]) begin
          req_taken[k] = 1'b1;
          ctx_taken[int'(req[k].ctx)]++;
        end
      end

      // cycles each client waits on its request, and limited contexts
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        if (req_valid[k] && !req_ready[k]) begin
          hold_cycles[k]++;
          if (iso_window && int'(req[k].ctx) == iso_wait_ctx && hold_cycles[k] > iso_wait_max) begin
            iso_wait_max = hold_cycles[k];
          end
        end else begin
          hold_cycles[k] = 0;
        end
      end
      if (iso_window) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_limited[c]) limited_cycles[c]++;
          if (ctx_held[c]) held_cycles[c]++;
          if (ctx_bucket_held[c]) bucket_cycles[c]++;
        end
      end

      // the bucket flag is part of the held flag, and never set for a
      // context whose rate has been zero for the last three cycles
      if ((ctx_bucket_held & ~ctx_held) != '0) begin
        bucket_not_held++;
        if (bucket_not_held <= 3) begin
          fail($sformatf("bucket flags %b outside held flags %b", ctx_bucket_held, ctx_held));
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_bucket_held[c] && rate_zero_hist[0][c] && rate_zero_hist[1][c] && rate_zero_hist[2][c]) begin
          bucket_no_rate++;
          if (bucket_no_rate <= 3) fail($sformatf("ctx %0d flagged held by its bucket with rate 0", c));
        end
        rate_zero_hist[2][c] = rate_zero_hist[1][c];
        rate_zero_hist[1][c] = rate_zero_hist[0][c];
        rate_zero_hist[0][c] = ctx_cfg[c].rate == '0;
      end
      if ((ctx_held & ~ctx_bucket_held) != '0) cap_only_cycles++;

      // a context held by its bucket or cap is limited too
      if ((ctx_held & ~ctx_limited) != '0) begin
        held_not_limited++;
        if (held_not_limited <= 3) fail($sformatf("held flags %b outside limited flags %b", ctx_held, ctx_limited));
      end

      // compare the limited flag with the ID lists of ctx 0 a cycle earlier
      if (id_window) begin
        if (id_full_prev) begin
          id_full_cycles++;
          if (!ctx_limited[0]) id_full_missed++;
          if (ctx_held[0]) id_full_held++;
        end
        id_full_prev = ids_full_of(0) && waiting_of(0) > 0;
      end

      if ($test$plusargs("trace") && (arvalid && arready)) $display("[%0d] AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      if ($test$plusargs("trace") && rvalid) $display("[%0d] R id %0d last %0d rready %0d cnt %0d", cycle, rid, rlast, rready, u_dut.id_cnt_r[rid]);
      // a real-time read takes one of its least loaded IDs, within its share of lendable IDs
      if (arvalid && ar_new && is_rt(int'(araddr[26:24]))) begin
        int ctx;
        int best;
        int held;
        int share;
        int kept;
        bit ok[16];
        bit keep[16];
        ctx = int'(araddr[26:24]);
        // the master chose this read in the cycle before, on that cycle's counts
        share = share_hist[2][ctx];
        held = held_in(prev_cnt, prev_ctx, ctx);
        if (held > share) over_share_checks++;
        // over its share, a context keeps the lowest lendable IDs it held a cycle earlier
        kept = 0;
        for (int i = 0; i < 16; i++) keep[i] = 1'b0;
        for (int i = 8; i < 16; i++) begin
          if (prev2_cnt[i] != 0 && prev2_ctx[i] == ctx) begin
            keep[i] = kept < share;
            kept++;
          end
        end
        for (int i = 0; i < 16; i++) ok[i] = (i == ctx);
        for (int i = 8; i < 16; i++) begin
          if (prev_cnt[i] == 0) begin
            ok[i] = held < share;
            if (!ok[i]) share_bound_checks++;
          end else begin
            ok[i] = prev_ctx[i] == ctx && (held <= share || keep[i]);
          end
        end
        best = 64;
        for (int i = 0; i < 16; i++) begin
          if (prev_cnt[i] >= 64) ok[i] = 1'b0;
          if (ok[i] && prev_cnt[i] < best) best = prev_cnt[i];
        end
        if (held > share && arid >= 8 && ok[arid]) kept_choices++;
        if (!ok[arid]) begin
          fail($sformatf("RT ctx %0d took ID %0d holding %0d lendable IDs, share %0d", ctx, arid, held, share));
        end else if (prev_cnt[arid] != best) begin
          fail($sformatf("RT ctx %0d took ID %0d with %0d reads out, least is %0d", ctx, arid, prev_cnt[arid], best));
        end
        least_loaded_checks++;
      end

      // AR handshake
      if (arvalid && arready) begin
        int ctx;
        int client;
        int tag;
        int key;
        burst_t b;
        ctx = int'(araddr[26:24]);
        client = int'(araddr[21:20]);
        tag = int'(araddr[19:12]);
        key = key_of(client, tag);
        if (!reads.exists(key) || reads[key].issued || reads[key].addr != araddr) begin
          fail($sformatf("AR for an unknown read addr %h", araddr));
        end else begin
          reads[key].issued = 1'b1;
          reads[key].id = int'(arid);
          if (int'(arlen) != reads[key].len) fail($sformatf("arlen %0d for len %0d", arlen, reads[key].len));
          if (aruser != ctx_cfg[ctx].sid) fail($sformatf("aruser %h for ctx %0d", aruser, ctx));
          if (arprot != ctx_cfg[ctx].prot) fail($sformatf("arprot %0d for ctx %0d", arprot, ctx));
          if (arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011) fail("arsize, arburst or arcache");
          if (id_out_cnt[arid] > 0 && id_out_ctx[arid] != ctx) begin
            fail($sformatf("ID %0d carries ctx %0d and %0d", arid, id_out_ctx[arid], ctx));
          end
          if (!is_rt(ctx) && int'(arid) != ctx) fail($sformatf("BE ctx %0d on ID %0d", ctx, arid));
          if (is_rt(ctx) && int'(arid) != ctx && arid < 8) fail($sformatf("RT ctx %0d on ID %0d", ctx, arid));
          ctx_out[ctx]++;
          if (ctx_cfg[ctx].out_cap != 8'hFF && ctx_out[ctx] > int'(ctx_cfg[ctx].out_cap)) begin
            fail($sformatf("ctx %0d has %0d reads outstanding, cap %0d", ctx, ctx_out[ctx], ctx_cfg[ctx].out_cap));
          end
          if (arid >= 8) lend_issues[ctx]++;
          ctx_id_issues[ctx][arid]++;
          if (arid >= 8 && first_lend_on && active_since[ctx] >= 0 && first_lend_wait[ctx] < 0) begin
            first_lend_wait[ctx] = cycle - active_since[ctx];
          end
          id_out_cnt[arid]++;
          id_out_ctx[arid] = ctx;
          b.key = key;
          b.addr = araddr;
          b.len = int'(arlen);
          b.ctx = ctx;
          b.due = cycle + lat_min + $urandom % (lat_max - lat_min + 1);
          id_q[arid].push_back(b);
          ar_order.push_back(ctx);
          if (rate_window && ctx == RATE_CTX) rate_bytes += 32 * (arlen + 1);
          if (iso_window) win_bytes[ctx] += 32 * (arlen + 1);
        end
      end

      ar_new = !arvalid || arready;

      // response to the client, from beats the master has registered
      if (rsp_valid != '0 && !$onehot(rsp_valid)) fail("two clients get one beat");
      if (rsp_valid != '0 && r_in_slice == 0) fail("response valid without a registered R beat");
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        if (rsp_valid[k] && rsp_ready[k]) begin
          int key;
          key = key_of(k, int'(rsp.tag));
          r_in_slice--;
          if (!reads.exists(key) || !reads[key].issued) begin
            fail($sformatf("client %0d got tag %0d it has not asked for", k, rsp.tag));
          end else begin
            read_t r;
            r = reads[key];
            if (int'(rsp.ctx) != r.ctx) fail($sformatf("tag %0d ctx %0d expected %0d", rsp.tag, rsp.ctx, r.ctx));
            if (rsp.data != data_of(r.addr + 32 * r.beats)) fail($sformatf("client %0d tag %0d beat %0d data", k, rsp.tag, r.beats));
            if (rsp.resp != r.resp) fail($sformatf("client %0d tag %0d resp %0d", k, rsp.tag, rsp.resp));
            if (rsp.last != (r.beats == r.len)) fail($sformatf("client %0d tag %0d last on beat %0d", k, rsp.tag, r.beats));
            // a read is outstanding until its last beat reaches the client
            if (r.beats == r.len) begin
              ctx_done[r.ctx]++;
              id_out_cnt[r.id]--;
              ex_cnt[r.id]--;
              out_now[r.ctx]--;
              ctx_out[r.ctx]--;
              ctx_taken[r.ctx]--;
              reads.delete(key);
            end else begin
              reads[key].beats++;
            end
          end
        end
      end

      // R handshake
      if (rvalid && rready) begin
        r_in_slice++;
        if (r_in_slice > 2) fail("more than two R beats held in the master");
        if (burst_beat == 0 && slr_tb_mem_pkg::resp_of(burst.addr) >= 2) begin
          bus_err_t e;
          e.ctx = 3'(burst.ctx);
          e.resp = axi_resp_e'(slr_tb_mem_pkg::resp_of(burst.addr));
          e.addr = burst.addr;
          err_expected.push_back(e);
        end
        r_taken = 1'b1;
        if (rlast) begin
          void'(id_q[burst_id].pop_front());
          burst_on = 1'b0;
        end else begin
          burst_beat++;
        end
      end

      // error reports
      if (err_valid) begin
        errors_reported++;
        if (err_expected.size() == 0) begin
          fail("error reported without a failing read");
        end else begin
          bus_err_t e;
          e = err_expected.pop_front();
          if (err != e) fail($sformatf("error ctx %0d resp %0d addr %h, expected ctx %0d resp %0d addr %h",
                                       err.ctx, err.resp, err.addr, e.ctx, e.resp, e.addr));
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_progress[c]) ctx_progress_seen[c]++;
      end

      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $finish;
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic stop_clients_and_drain(int limit);
    int waited;
    client_on = '{default: 1'b0};
    waited = 0;
    while ((reads.size() != 0 || req_valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (reads.size() != 0) fail($sformatf("%0d reads did not complete", reads.size()));
    wait_cycles(4);
  endtask

  task automatic reset_state();
    reads.delete();
    for (int i = 0; i < 16; i++) begin
      id_q[i].delete();
      id_out_cnt[i] = 0;
      id_out_ctx[i] = -1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_out[c] = 0;
      ctx_taken[c] = 0;
      ctx_done[c] = 0;
      ctx_progress_seen[c] = 0;
    end
    err_expected.delete();
    burst_on = 1'b0;
    r_in_slice = 0;
  endtask

  // reads of a context the master has taken and not yet sent
  function automatic int waiting_of(int ctx);
    int n;
    n = 0;
    foreach (reads[key]) begin
      if (reads[key].ctx == ctx && !reads[key].issued) n++;
    end
    for (int k = 0; k < NUM_CLIENTS; k++) begin
      if (req_valid[k] && !req_taken[k] && int'(req[k].ctx) == ctx) n--;
    end
    return n;
  endfunction

  task automatic open_window();
    for (int c = 0; c < NUM_CTX; c++) begin
      win_bytes[c] = 0;
      limited_cycles[c] = 0;
      held_cycles[c] = 0;
      bucket_cycles[c] = 0;
    end
    iso_wait_max = 0;
    iso_window = 1'b1;
  endtask

  function automatic longint rate_floor(longint cycles);
    return RATE_BYTES * (cycles / CYCLES_PER_US) - RATE_DEPTH - 512;
  endfunction

  function automatic void check_counts(string phase);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_progress_seen[c] != ctx_done[c]) begin
        fail($sformatf("%s: ctx %0d progress pulses %0d, reads done %0d", phase, c, ctx_progress_seen[c], ctx_done[c]));
      end
    end
    if (err_expected.size() != 0) fail($sformatf("%s: %0d errors not reported", phase, err_expected.size()));
    if (!idle || ctx_busy != '0) fail($sformatf("%s: not idle after draining", phase));
  endfunction

  initial begin
    int done_before[NUM_CTX];
    int rt_seen;
    int be_seen;
    int first;
    bit order_ok;
    longint window_start;
    longint window_cycles;
    longint bound_hi;
    longint bound_lo;

    configure();
    reset_state();
    client_on = '{default: 1'b0};
    client_ctx_mask = '{default: 8'hff};
    next_tag = '{default: 0};
    arready = 1'b0;
    rsp_ready = '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    // random traffic from all clients
    $display("phase 1: random traffic, reordering, errors and backpressure");
    client_on = '{default: 1'b1};
    client_ctx_mask[1] = 8'h0f;
    wait_cycles(30000);
    stop_clients_and_drain(20000);
    begin
      int total;
      total = 0;
      for (int c = 0; c < NUM_CTX; c++) total += ctx_done[c];
      $display("phase 1: %0d reads completed, %0d errors reported, %0d ID choices checked",
               total, errors_reported, least_loaded_checks);
      if (least_loaded_checks < 1000) fail("too few ID choices checked");
      $display("idle lendable IDs held back by a context's share: %0d choices", share_bound_checks);
      if (share_bound_checks == 0) fail("no ID choice met the lendable-ID share");
      if (total < 2000) fail("too few reads completed in phase 1");
      if (errors_reported == 0) fail("no error injected in phase 1");
      $display("phase 1: a context held by its cap and not its bucket in %0d cycles", cap_only_cycles);
      if (cap_only_cycles == 0) fail("no context was held by its cap alone in phase 1");
    end
    check_counts("phase 1");

    // real-time reads leave before best-effort ones
    $display("phase 2: real-time first");
    hold_ar = 1'b1;
    ar_order.delete();
    max_len = 0;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[0] = 8'h01;
    client_ctx_mask[2] = 8'h10;
    ctx_cfg[0].out_cap = 8'd64;
    ctx_cfg[4].out_cap = 8'd16;
    client_on[0] = 1'b1;
    client_on[2] = 1'b1;
    wait_cycles(60);
    client_on = '{default: 1'b0};
    wait_cycles(4);
    hold_ar = 1'b0;
    stop_clients_and_drain(5000);
    first = 1;
    order_ok = 1'b1;
    rt_seen = 0;
    be_seen = 0;
    // the first read was loaded before the queues filled
    for (int n = 1; n < ar_order.size(); n++) begin
      if (ar_order[n] == 4) be_seen++;
      if (ar_order[n] == 0) begin
        rt_seen++;
        if (be_seen > 0) order_ok = 1'b0;
      end
    end
    $display("phase 2: %0d reads, %0d real-time after the first", ar_order.size(), rt_seen);
    if (!order_ok) fail("a best-effort read went out while a real-time read was waiting");
    if (rt_seen < 3 || be_seen < 3) fail("phase 2 did not queue both classes");
    check_counts("phase 2");

    // token bucket over a long window
    $display("phase 3: token bucket of ctx %0d, %0d bytes per us", RATE_CTX, RATE_BYTES);
    max_len = 3;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[2] = 1 << RATE_CTX;
    client_on = '{default: 1'b0};
    client_on[2] = 1'b1;
    valid_pct = 100;
    wait_cycles(2000);
    rate_bytes = 0;
    rate_window = 1'b1;
    window_start = cycle;
    wait_cycles(40000);
    rate_window = 1'b0;
    window_cycles = cycle - window_start;
    valid_pct = 60;
    stop_clients_and_drain(40000);
    bound_hi = RATE_DEPTH + RATE_BYTES * (window_cycles / CYCLES_PER_US + 1);
    bound_lo = RATE_BYTES * (window_cycles / CYCLES_PER_US) - RATE_DEPTH - 512;
    $display("phase 3: %0d bytes in %0d cycles, allowed %0d to %0d", rate_bytes, window_cycles, bound_lo, bound_hi);
    if (rate_bytes > bound_hi) fail("token bucket let too many bytes through");
    if (rate_bytes < bound_lo) fail("token bucket held back a saturating context");
    check_counts("phase 3");

    // a read that never returns blocks only its own context
    $display("phase 4: a stuck read on ctx 6 does not block the others");
    client_ctx_mask = '{default: 8'hff};
    client_ctx_mask[1] = 8'h0f;
    for (int c = 0; c < NUM_CTX; c++) done_before[c] = ctx_done[c];
    stall_ctx = 6;
    polite = 1'b1;
    client_on = '{default: 1'b1};
    wait_cycles(20000);
    client_on = '{default: 1'b0};
    for (int c = 0; c < NUM_CTX; c++) begin
      if (c != 6 && ctx_done[c] - done_before[c] < 40) begin
        fail($sformatf("ctx %0d completed only %0d reads while ctx 6 was stuck", c, ctx_done[c] - done_before[c]));
      end
    end
    if (ctx_done[6] != done_before[6]) fail("ctx 6 completed a read while stuck");
    if (!ctx_busy[6]) fail("ctx 6 not busy with a stuck read");
    $display("phase 4: others completed, ctx 6 busy");
    stall_ctx = -1;
    polite = 1'b0;
    stop_clients_and_drain(20000);
    check_counts("phase 4");

    // a context with an empty bucket and a full queue holds no other context
    $display("phase 6: ctx 1 bucket empty, shared client keeps ctx 2 moving");
    @(negedge clk);
    ctx_cfg[1].rate = 16'd1;
    ctx_cfg[1].depth = 16'd0;
    for (int c = 2; c <= 3; c++) begin
      ctx_cfg[c].rate = 16'(RATE_BYTES);
      ctx_cfg[c].depth = 16'(RATE_DEPTH);
    end
    max_len = 3;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[0] = 8'h06;
    client_ctx_mask[1] = 8'h08;
    client_ctx_mask[2] = 1 << RATE_CTX;
    client_pct = '{8, -1, -1};
    skew_client = 0;
    skew_ctx = 1;
    skew_pct = 10;
    valid_pct = 100;
    iso_wait_ctx = 2;
    client_on = '{default: 1'b1};
    wait_cycles(2000);
    open_window();
    window_start = cycle;
    wait_cycles(8000);
    iso_window = 1'b0;
    window_cycles = cycle - window_start;
    begin
      int waiting;
      waiting = waiting_of(1);
      $display("phase 6: ctx 1 holds %0d reads, client 0 waited at most %0d cycles on ctx 2",
               waiting, iso_wait_max);
      $display("phase 6: bytes ctx 2 %0d, ctx 3 %0d, ctx %0d %0d in %0d cycles, floor %0d",
               win_bytes[2], win_bytes[3], RATE_CTX, win_bytes[RATE_CTX], window_cycles,
               rate_floor(window_cycles));
      if (waiting < 20) fail("phase 6: too few ctx 1 reads queued to show isolation");
      if (win_bytes[1] != 0) fail("ctx 1 sent a read with an empty bucket");
      if (iso_wait_max > ISO_WAIT_MAX) fail("a ctx 2 request waited behind ctx 1");
      if (win_bytes[2] < 32 * 8000 * 8 / 100 / 2) fail("ctx 2 moved too little on the shared client");
      if (win_bytes[3] < rate_floor(window_cycles)) fail("ctx 3 fell below its rate");
      if (win_bytes[RATE_CTX] < rate_floor(window_cycles)) fail("ctx 5 fell below its rate");
      if (limited_cycles[1] < window_cycles * 99 / 100) fail("ctx 1 not shown as limited");
      if (held_cycles[1] < window_cycles * 99 / 100) fail("ctx 1 not shown as held by its own bucket");
      if (bucket_cycles[1] < window_cycles * 99 / 100) fail("ctx 1 not flagged held by its bucket");
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((c == 0 || c == 4 || c >= 6) && limited_cycles[c] != 0) begin
          fail($sformatf("ctx %0d shown as limited without reads", c));
        end
      end
    end

    // fill ctx 1 from two clients until its queue is full
    $display("phase 6: ctx 1 queue full, ctx %0d keeps its rate", RATE_CTX);
    client_ctx_mask[0] = 8'h02;
    client_ctx_mask[1] = 8'h02;
    client_pct = '{-1, -1, -1};
    skew_client = -1;
    begin
      int waited;
      waited = 0;
      while (!(hold_cycles[0] > 100 && hold_cycles[1] > 100) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail("ctx 1 queue did not fill");
    end
    open_window();
    window_start = cycle;
    wait_cycles(6000);
    iso_window = 1'b0;
    window_cycles = cycle - window_start;
    $display("phase 6: ctx 1 holds %0d reads, ctx %0d sent %0d bytes in %0d cycles, floor %0d",
             waiting_of(1), RATE_CTX, win_bytes[RATE_CTX], window_cycles, rate_floor(window_cycles));
    if (waiting_of(1) != QUEUE_READS) begin
      fail($sformatf("ctx 1 queue holds %0d reads, expected %0d", waiting_of(1), QUEUE_READS));
    end
    if (win_bytes[RATE_CTX] < rate_floor(window_cycles)) fail("ctx 5 fell below its rate");
    if (limited_cycles[1] + 1 < window_cycles) fail("ctx 1 not shown as limited with a full queue");

    // let ctx 1 drain, changing the bucket away from the sampling edge
    @(negedge clk);
    ctx_cfg[1].rate = '0;
    for (int c = 2; c <= 3; c++) ctx_cfg[c].rate = '0;
    valid_pct = 60;
    stop_clients_and_drain(40000);
    check_counts("phase 6");

    // run ctx 0 alone on the lendable IDs, then open three more real-time contexts
    $display("phase 7: ctx 0 over its lendable-ID share after contexts 1 to 3 open");
    @(negedge clk);
    for (int c = 1; c <= 3; c++) ctx_cfg[c].open = 1'b0;
    ctx_cfg[0].out_cap = 8'd200;
    lat_min = 200;
    lat_max = 400;
    max_len = 1;
    client_ctx_mask = '{default: 8'h01};
    client_on = '{default: 1'b1};
    wait_cycles(300);
    begin
      int alone;
      int waited;
      alone = lend_held_of(0);
      $display("phase 7: ctx 0 alone holds %0d lendable IDs (share 8)", alone);
      if (alone <= 2) fail("ctx 0 alone took too few lendable IDs to pass its later share");

      // open the others while the AR channel is held
      hold_ar = 1'b1;
      wait_cycles(2);
      @(negedge clk);
      for (int c = 1; c <= 3; c++) ctx_cfg[c].open = 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        lend_issues[c] = 0;
        active_since[c] = -1;
        first_lend_wait[c] = -1;
      end
      first_lend_on = 1'b1;
      over_share_checks = 0;
      kept_choices = 0;
      wait_cycles(3);
      client_ctx_mask = '{default: 8'h0f};
      hold_ar = 1'b0;

      // wait for the others' demand to cut the share of ctx 0, then for it to drain
      waited = 0;
      while (held_in(cur_cnt, cur_ctx, 0) <= share_hist[1][0] && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      $display("phase 7: ctx 0 holds %0d lendable IDs over its share of %0d after %0d cycles",
               held_in(cur_cnt, cur_ctx, 0), share_hist[1][0], waited);
      if (waited >= 5000) fail("the share of ctx 0 never fell below what it held");
      waited = 0;
      while (held_in(cur_cnt, cur_ctx, 0) > share_hist[1][0] && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      $display("phase 7: ctx 0 back within its share of %0d after %0d cycles, %0d choices over it",
               share_hist[1][0], waited, over_share_checks);
      if (waited >= 5000) fail("ctx 0 did not come back within its share");
      if (over_share_checks == 0) fail("no ID choice of ctx 0 was made over its share");
      $display("phase 7: %0d reads of ctx 0 over its share went on the lendable IDs it kept",
               kept_choices);
      if (kept_choices == 0) fail("ctx 0 over its share sent nothing on the lendable IDs it kept");
      wait_cycles(2000);
      first_lend_on = 1'b0;
      $display("phase 7: reads on lendable IDs, ctx 1 %0d, ctx 2 %0d, ctx 3 %0d", lend_issues[1],
               lend_issues[2], lend_issues[3]);
      $display("phase 7: first lendable ID after %0d, %0d and %0d cycles of demand",
               first_lend_wait[1], first_lend_wait[2], first_lend_wait[3]);
      for (int c = 1; c <= 3; c++) begin
        if (lend_issues[c] == 0) fail($sformatf("ctx %0d took no lendable ID", c));
      end
    end
    client_on = '{default: 1'b0};
    lat_min = 4;
    lat_max = 60;
    stop_clients_and_drain(20000);
    check_counts("phase 7");

    // four open real-time contexts that read nothing leave ctx 0 all eight lendable IDs
    $display("phase 8: ctx 0 beside four idle real-time contexts");
    @(negedge clk);
    ctx_cfg[4].be_class = 1'b0;
    ctx_cfg[0].out_cap = 8'd200;
    lat_min = 350;
    lat_max = 400;
    max_len = 1;
    client_ctx_mask = '{default: 8'h01};
    client_on = '{default: 1'b1};
    wait_cycles(1500);
    $display("phase 8: ctx 0 holds %0d lendable IDs beside idle contexts (share 8)", lend_held_of(0));
    if (lend_held_of(0) <= 2) fail("phase 8: idle real-time contexts lowered the share of ctx 0");

    // Four others start reading and the reads of ctx 1 hang, so ctx 1 has
    // the largest demand and takes the spare IDs, and ctx 0 keeps one.
    $display("phase 8: ctx 0 waits on its two ID lists beside a larger demand of ctx 1");
    @(negedge clk);
    ctx_cfg[1].out_cap = 8'd255;
    stall_ctx = 1;
    client_ctx_mask[1] = 8'h02;
    client_ctx_mask[2] = 8'h1e;
    wait_cycles(1500);
    open_window();
    id_full_cycles = 0;
    id_full_missed = 0;
    id_full_held = 0;
    id_full_prev = 1'b0;
    id_window = 1'b1;
    window_start = cycle;
    wait_cycles(6000);
    id_window = 1'b0;
    iso_window = 1'b0;
    window_cycles = cycle - window_start;
    $display("phase 8: ctx 0 holds %0d lendable IDs, ID lists full in %0d of %0d cycles, limited in %0d, not limited while full %0d",
             lend_held_of(0), id_full_cycles, window_cycles, limited_cycles[0], id_full_missed);
    if (id_full_cycles < window_cycles / 5) fail("phase 8: ctx 0 did not fill its ID lists");
    if (id_full_missed > id_full_cycles / 50) fail("phase 8: ctx 0 waits on its IDs without being limited");
    $display("phase 8: ctx 0 flagged held by its own bucket or cap in %0d of the cycles its ID lists were full (bound 0)",
             id_full_held);
    if (id_full_held != 0) fail("phase 8: ctx 0 waits on shared IDs only and is flagged held by its own limits");
    if (win_bytes[0] == 0) fail("phase 8: ctx 0 sent no read");
    // over its share, ctx 0 may only be draining after a recent drop
    if (held_in(cur_cnt, cur_ctx, 0) > share_hist[1][0] && cycle - share_drop_cycle[0] > 2000) begin
      fail($sformatf("phase 8: ctx 0 holds more than its share of %0d lendable IDs %0d cycles after it fell",
                     share_hist[1][0], cycle - share_drop_cycle[0]));
    end
    for (int c = 1; c <= 4; c++) begin
      if (win_bytes[c] == 0) fail($sformatf("phase 8: ctx %0d sent no read, so it was not active", c));
    end
    $display("phase 8: the shares changed %0d times over the run", share_changes);
    client_on = '{default: 1'b0};
    stall_ctx = -1;
    lat_min = 4;
    lat_max = 60;
    stop_clients_and_drain(40000);
    @(negedge clk);
    ctx_cfg[4].be_class = 1'b1;
    check_counts("phase 8");

    // two real-time contexts with demand 3:1 split the lendable IDs
    $display("phase 9: lendable IDs of ctx 0 and ctx 1 at demand 3:1");
    @(negedge clk);
    ctx_cfg[0].out_cap = 8'd200;
    ctx_cfg[1].out_cap = 8'd200;
    lat_min = 300;
    lat_max = 340;
    max_len = 0;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[0] = 8'h01;
    client_ctx_mask[1] = 8'h02;
    client_pct = '{30, 10, -1};
    client_on = '{1'b1, 1'b1, 1'b0};
    wait_cycles(3000);
    for (int c = 0; c < NUM_CTX; c++) begin
      held_sum[c] = 0;
      demand_sum[c] = 0;
      held_min[c] = 8;
    end
    split_cycles = 0;
    split_window = 1'b1;
    wait_cycles(10000);
    split_window = 1'b0;
    begin
      ctx_int_t mean_demand;
      ctx_int_t expected;
      real held_mean[2];
      real ratio;
      for (int c = 0; c < NUM_CTX; c++) mean_demand[c] = int'(demand_sum[c] / split_cycles);
      rule_shares(mean_demand, expected);
      for (int c = 0; c < 2; c++) held_mean[c] = real'(held_sum[c]) / real'(split_cycles);
      ratio = held_mean[0] / held_mean[1];
      $display("phase 9: mean demand %0d and %0d, rule shares %0d and %0d", mean_demand[0],
               mean_demand[1], expected[0], expected[1]);
      $display("phase 9: mean lendable IDs held %0.2f and %0.2f (ratio %0.2f), least %0d and %0d",
               held_mean[0], held_mean[1], ratio, held_min[0], held_min[1]);
      if (mean_demand[0] < 2 * mean_demand[1] || mean_demand[0] > 4 * mean_demand[1]) begin
        fail("phase 9: the demand is not near 3:1");
      end
      for (int c = 0; c < 2; c++) begin
        if (held_mean[c] < real'(expected[c]) - 0.75 || held_mean[c] > real'(expected[c])) begin
          fail($sformatf("phase 9: ctx %0d holds %0.2f lendable IDs on average, rule share %0d",
                         c, held_mean[c], expected[c]));
        end
        if (held_min[c] < 1) fail($sformatf("phase 9: ctx %0d held no lendable ID", c));
      end
      if (ratio < 2.4 || ratio > 3.6) fail("phase 9: the lendable IDs are not split about 3:1");
    end
    client_pct = '{-1, -1, -1};
    stop_clients_and_drain(20000);
    check_counts("phase 9");

    // A lendable ID of ctx 0 hangs. The other IDs of ctx 0 keep going, and
    // best-effort ctx 4, idle until then, reads on its reserved ID.
    $display("phase 10: a hung read on ID 8 beside best-effort ctx 4");
    lat_min = 20;
    lat_max = 60;
    max_len = 1;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[0] = 8'h01;
    client_ctx_mask[2] = 8'h10;
    client_pct = '{40, -1, 20};
    client_on = '{1'b1, 1'b0, 1'b0};
    begin
      int waited;
      int done_0;
      int done_4;
      int others_0;
      int hung;
      waited = 0;
      while (ex_cnt[8] == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) fail("phase 10: ctx 0 never sent on ID 8");
      stall_id = 8;
      wait_cycles(2000);
      hung = ex_cnt[8];
      done_0 = ctx_done[0];
      done_4 = ctx_done[4];
      others_0 = 0;
      for (int i = 0; i < 16; i++) begin
        if (i != 8) others_0 -= ctx_id_issues[0][i];
      end
      client_on[2] = 1'b1;
      wait_cycles(6000);
      client_on = '{default: 1'b0};
      waited = 0;
      while (waiting_of(4) + ctx_out[4] > 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      for (int i = 0; i < 16; i++) begin
        if (i != 8) others_0 += ctx_id_issues[0][i];
      end
      $display("phase 10: %0d reads hung on ID 8, ctx 0 completed %0d and sent %0d on its other IDs, ctx 4 completed %0d",
               ex_cnt[8], ctx_done[0] - done_0, others_0, ctx_done[4] - done_4);
      if (hung == 0 || ex_cnt[8] < hung) fail("phase 10: the reads on ID 8 did not hang");
      if (ctx_done[4] - done_4 < 200) fail("phase 10: best-effort ctx 4 completed too few reads");
      if (waiting_of(4) + ctx_out[4] > 0) fail("phase 10: reads of ctx 4 did not complete");
      if (ctx_done[0] - done_0 < 500) fail("phase 10: ctx 0 stopped beside its hung ID");
      if (others_0 < 500) fail("phase 10: ctx 0 sent too few reads on its other IDs");
    end
    stall_id = -1;
    client_pct = '{-1, -1, -1};
    stop_clients_and_drain(20000);
    check_counts("phase 10");

    // An OUT_CAP of 255 sets no cap, so a real-time context can have more
    // than 255 reads out, as 128 fills of two reads need.
    $display("phase 11: ctx 0 at OUT_CAP 255 with long read latencies");
    @(negedge clk);
    ctx_cfg[0].out_cap = 8'hFF;
    lat_min = 350;
    lat_max = 400;
    max_len = 0;
    client_ctx_mask = '{default: 0};
    client_ctx_mask[0] = 8'h01;
    client_ctx_mask[1] = 8'h01;
    client_on = '{1'b1, 1'b1, 1'b0};
    wait_cycles(1000);
    open_window();
    begin
      int peak;
      int over_cycles;
      peak = 0;
      over_cycles = 0;
      for (int i = 0; i < 3000; i++) begin
        @(posedge clk);
        if (ctx_out[0] > peak) peak = ctx_out[0];
        if (ctx_out[0] > 255) over_cycles++;
      end
      iso_window = 1'b0;
      $display("phase 11: ctx 0 had up to %0d reads outstanding, over 255 in %0d of 3000 cycles, limited in %0d",
               peak, over_cycles, limited_cycles[0]);
      if (peak <= 255) fail("phase 11: ctx 0 was held at 255 reads outstanding");
      if (limited_cycles[0] != 0) fail("phase 11: ctx 0 was flagged limited with no cap");
    end
    client_on = '{default: 1'b0};
    lat_min = 4;
    lat_max = 60;
    stop_clients_and_drain(20000);
    check_counts("phase 11");

    // block reset in mid-traffic, together with the memory model
    $display("phase 5: reset in mid-traffic and a request right after it");
    client_ctx_mask = '{default: 8'hff};
    client_ctx_mask[1] = 8'h0f;
    client_on = '{default: 1'b1};
    wait_cycles(3000);
    @(negedge clk);
    rst_n = 1'b0;
    client_on = '{default: 1'b0};
    wait_cycles(3);
    reset_state();
    inject = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    inject = 1'b0;
    // a request in the first cycle after reset
    begin
      read_t r;
      r.ctx = 1;
      r.client = 0;
      r.tag = 200;
      r.addr = addr_of(1, 0, 200);
      r.len = 1;
      r.issued = 1'b0;
      r.beats = 0;
      r.resp = 2'b00;
      reads[key_of(0, 200)] = r;
      @(posedge clk);
      if (!req_valid[0] || !req_ready[0]) fail("request in the first cycle after reset not taken");
    end
    stop_clients_and_drain(5000);
    if (ctx_done[1] != 1) fail("read after reset did not complete");
    check_counts("phase 5");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
