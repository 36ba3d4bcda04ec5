// AXI4 memory slave BFM

module slr_axi_mem (
  input  logic         i_clk,
  input  logic         i_rst_n,

  // read address
  input  logic         i_arvalid,
  output logic         o_arready,
  input  logic [39:0]  i_araddr,
  input  logic [3:0]   i_arid,
  input  logic [7:0]   i_arlen,
  input  logic [2:0]   i_arsize,
  input  logic [1:0]   i_arburst,
  input  logic [2:0]   i_arprot,
  input  logic [3:0]   i_arcache,
  input  logic [7:0]   i_aruser,

  // read data
  output logic         o_rvalid,
  input  logic         i_rready,
  output logic [255:0] o_rdata,
  output logic [3:0]   o_rid,
  output logic [1:0]   o_rresp,
  output logic         o_rlast,

  // write address
  input  logic         i_awvalid,
  output logic         o_awready,
  input  logic [39:0]  i_awaddr,
  input  logic [3:0]   i_awid,
  input  logic [7:0]   i_awlen,
  input  logic [2:0]   i_awsize,
  input  logic [1:0]   i_awburst,
  input  logic [2:0]   i_awprot,
  input  logic [3:0]   i_awcache,
  input  logic [7:0]   i_awuser,

  // write data
  input  logic         i_wvalid,
  output logic         o_wready,
  input  logic [255:0] i_wdata,
  input  logic [31:0]  i_wstrb,
  input  logic         i_wlast,

  // write response
  output logic         o_bvalid,
  input  logic         i_bready,
  output logic [3:0]   o_bid,
  output logic [1:0]   o_bresp
);

  localparam int NUM_IDS = 16;
  localparam int BEAT_BYTES = 32;

  typedef struct {
    longint unsigned addr;
    int              id;
    int              len;
    int              user;
    bit [1:0]        resp;
    longint unsigned due;
    longint unsigned accepted;
  } req_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     lat_min;
    int unsigned     lat_max;
  } latency_range_t;

  // settings, changed by tasks between phases of a test
  int unsigned lat_min = 150;
  int unsigned lat_max = 400;
  int unsigned ar_stall_pct = 10;
  int unsigned r_gap_pct = 10;
  int unsigned aw_stall_pct = 10;
  int unsigned w_stall_pct = 10;
  int unsigned b_lat_min = 10;
  int unsigned b_lat_max = 60;
  int unsigned b_gap_pct = 10;
  bit          reorder = 1'b1;
  int unsigned r_rate = 0;
  int unsigned write_trace = 0;
  int unsigned seed = 32'h1234_5678;
  latency_range_t latency_ranges[$];

  // counters
  int unsigned     errors = 0;
  longint unsigned bytes_read = 0;
  longint unsigned bytes_written = 0;
  int unsigned     reads_of_user[256];
  int unsigned     writes_of_user[256];
  int              outstanding_user[256];
  int              outstanding_id[NUM_IDS];
  int              max_outstanding_id[NUM_IDS];
  int unsigned     read_bursts = 0;
  int unsigned     write_bursts = 0;
  int unsigned     reordered = 0;

  // latency split of the read being served, and totals
  int unsigned     r_drawn = 0;
  int unsigned     r_order_wait = 0;
  int unsigned     reads_of_id[NUM_IDS];
  longint unsigned drawn_sum = 0;
  longint unsigned order_wait_sum = 0;
  longint unsigned channel_wait_sum = 0;
  longint unsigned served_reads = 0;

  // internal state
  req_t            rd_queue[NUM_IDS][$];
  req_t            aw_queue[$];
  req_t            b_queue[NUM_IDS][$];
  longint unsigned head_since[NUM_IDS];
  bit              r_busy = 1'b0;
  int              r_id = 0;
  int              r_beat = 0;
  int              w_beat = 0;
  int              last_r_id = -1;
  longint unsigned cycle = 0;
  int unsigned     rng_state = 32'h1234_5678;
  int unsigned     r_credit = 0;

  // Use a private xorshift generator so a reset replays the same stall and
  // latency pattern, which the cycle-exact pose tests rely on.
  function automatic int unsigned rand32();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = (x == 0) ? 32'h9E37_79B9 : x;
    return rng_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  task automatic set_latency(input int unsigned lo, input int unsigned hi);
    lat_min = lo;
    lat_max = hi;
  endtask

  // Give reads that start in [lo, hi] their own latency range. The first range that holds
  // the address applies, and other reads keep lat_min to lat_max.
  function automatic void add_read_latency(input longint unsigned lo, input longint unsigned hi,
                                           input int unsigned min_cycles,
                                           input int unsigned max_cycles);
    latency_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.lat_min = min_cycles;
    range.lat_max = max_cycles;
    latency_ranges.push_back(range);
  endfunction

  function automatic void clear_read_latency();
    latency_ranges.delete();
  endfunction

  // Draw exactly one number per read whatever the ranges, so the stall and latency pattern of
  // a test without ranges is unchanged.
  function automatic int unsigned read_latency(input longint unsigned addr);
    foreach (latency_ranges[i]) begin
      if (addr >= latency_ranges[i].lo && addr <= latency_ranges[i].hi) begin
        return rand_range(latency_ranges[i].lat_min, latency_ranges[i].lat_max);
      end
    end
    return rand_range(lat_min, lat_max);
  endfunction

  task automatic set_backpressure(input int unsigned ar_pct, input int unsigned r_pct,
                                  input int unsigned aw_pct, input int unsigned w_pct,
                                  input int unsigned b_pct);
    ar_stall_pct = ar_pct;
    r_gap_pct = r_pct;
    aw_stall_pct = aw_pct;
    w_stall_pct = w_pct;
    b_gap_pct = b_pct;
  endtask

  // Limit read data to a number of beats per 256 cycles, 0 for no limit. Up to 16 beats of
  // credit build up while the channel is idle.
  function automatic void set_read_rate(input int unsigned beats_per_256);
    r_rate = beats_per_256;
    r_credit = 0;
  endfunction

  task automatic set_write_response(input int unsigned lo, input int unsigned hi,
                                    input int unsigned gap_pct);
    b_lat_min = lo;
    b_lat_max = hi;
    b_gap_pct = gap_pct;
  endtask

  function automatic int outstanding_reads();
    int total = 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      total += rd_queue[i].size();
    end
    return total;
  endfunction

  function automatic int outstanding_writes();
    int total = aw_queue.size();
    for (int i = 0; i < NUM_IDS; i++) begin
      total += b_queue[i].size();
    end
    return total;
  endfunction

  // reads of one stream ID waiting that a hold keeps
  function automatic int held_reads(input int user);
    int total = 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      foreach (rd_queue[i][k]) begin
        if (rd_queue[i][k].user == user &&
            slr_tb_mem_pkg::read_held(rd_queue[i][k].addr, user)) begin
          total++;
        end
      end
    end
    return total;
  endfunction

  function automatic int pending_write_responses();
    int total = 0;
    for (int i = 0; i < NUM_IDS; i++) begin
      total += b_queue[i].size();
    end
    return total;
  endfunction

  function automatic logic [255:0] beat_data(longint unsigned addr);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) begin
      data[32*w+:32] = slr_tb_mem_pkg::read32(addr + 4 * w);
    end
    return data;
  endfunction

  function automatic void clear_state();
    for (int i = 0; i < NUM_IDS; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
      outstanding_id[i] = 0;
    end
    aw_queue.delete();
    for (int u = 0; u < 256; u++) begin
      outstanding_user[u] = 0;
    end
    r_busy = 1'b0;
    r_credit = 0;
    w_beat = 0;
    last_r_id = -1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  initial begin
    for (int u = 0; u < 256; u++) begin
      reads_of_user[u] = 0;
      writes_of_user[u] = 0;
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      max_outstanding_id[i] = 0;
      reads_of_id[i] = 0;
      head_since[i] = 0;
    end
    if ($value$plusargs("MEM_LAT_MIN=%d", lat_min)) $display("mem: latency min %0d", lat_min);
    if ($value$plusargs("MEM_LAT_MAX=%d", lat_max)) $display("mem: latency max %0d", lat_max);
    void'($value$plusargs("MEM_WRITE_TRACE=%d", write_trace));
    clear_state();
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rdata = '0;
    o_rid = '0;
    o_rresp = '0;
    o_rlast = 1'b0;
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = '0;
  end

  always @(posedge i_clk) begin
    req_t req;
    int   candidates[$];
    int   pick;
    longint unsigned addr;
    bit [1:0] resp;

    cycle++;
    if (!i_rst_n) begin
      clear_state();
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
    end else begin

      // accept a read request
      if (i_arvalid && o_arready) begin
        req.addr = i_araddr;
        req.id = int'(i_arid);
        req.len = int'(i_arlen);
        req.user = int'(i_aruser);
        req.due = cycle + read_latency(i_araddr);
        req.accepted = cycle;
        if (i_arsize != 3'd5 || i_arburst != 2'b01 || i_arcache != 4'b0011) begin
          $display("ERROR mem: read 0x%010h size %0d burst %0d cache %04b, expected 5, INCR, 0011",
                   i_araddr, i_arsize, i_arburst, i_arcache);
          errors++;
        end
        if (i_araddr[4:0] != 5'd0) begin
          $display("ERROR mem: read address 0x%010h not 32-byte aligned", i_araddr);
          errors++;
        end
        if ((i_araddr & 40'hFFF) + (longint'(i_arlen) + 1) * BEAT_BYTES > 4096) begin
          $display("ERROR mem: read 0x%010h len %0d crosses 4 KB", i_araddr, i_arlen);
          errors++;
        end
        if (rd_queue[req.id].size() == 0) begin
          head_since[req.id] = cycle;
        end
        rd_queue[req.id].push_back(req);
        reads_of_id[req.id]++;
        outstanding_id[req.id]++;
        if (outstanding_id[req.id] > max_outstanding_id[req.id]) begin
          max_outstanding_id[req.id] = outstanding_id[req.id];
        end
        outstanding_user[req.user]++;
        reads_of_user[req.user]++;
        read_bursts++;
      end

      // complete a read beat
      if (o_rvalid && i_rready) begin
        bytes_read += BEAT_BYTES;
        if (o_rlast) begin
          req = rd_queue[r_id].pop_front();
          head_since[r_id] = cycle;
          outstanding_id[r_id]--;
          outstanding_user[req.user]--;
          r_busy = 1'b0;
        end else begin
          r_beat++;
        end
      end

      // choose the next read beat, one burst at a time
      if (!(o_rvalid && !i_rready)) begin
        if (!r_busy) begin
          candidates.delete();
          for (int i = 0; i < NUM_IDS; i++) begin
            if (rd_queue[i].size() != 0 && rd_queue[i][0].due <= cycle &&
                !slr_tb_mem_pkg::read_held(rd_queue[i][0].addr, rd_queue[i][0].user)) begin
              candidates.push_back(i);
            end
          end
          if (candidates.size() != 0) begin
            pick = reorder ? candidates[rand32() % candidates.size()] : candidates[0];
            if (candidates.size() > 1 && pick != candidates[0]) begin
              reordered++;
            end
            r_busy = 1'b1;
            r_id = pick;
            r_beat = 0;

            // split the wait into the drawn latency, the wait behind earlier reads of the ID
            // and the wait for the channel
            req = rd_queue[pick][0];
            r_drawn <= int'(req.due - req.accepted);
            r_order_wait <= (head_since[pick] > req.due) ? int'(head_since[pick] - req.due) : 0;
            drawn_sum += req.due - req.accepted;
            order_wait_sum += (head_since[pick] > req.due) ? head_since[pick] - req.due : 0;
            channel_wait_sum += cycle - ((head_since[pick] > req.due) ? head_since[pick] : req.due);
            served_reads++;
          end
        end
        // The rate check follows the gap draw, so a run without a limit draws the same numbers.
        if (r_busy && !chance(r_gap_pct) && (r_rate == 0 || r_credit >= 256)) begin
          if (r_rate != 0) begin
            r_credit -= 256;
          end
          req = rd_queue[r_id][0];
          o_rvalid <= 1'b1;
          o_rid <= 4'(r_id);
          o_rdata <= beat_data(req.addr + longint'(r_beat) * BEAT_BYTES);
          o_rresp <= slr_tb_mem_pkg::resp_of(req.addr + longint'(r_beat) * BEAT_BYTES);
          o_rlast <= (r_beat == req.len);
        end else begin
          o_rvalid <= 1'b0;
          o_rlast <= 1'b0;
        end
      end

      // accept a write request
      if (i_awvalid && o_awready) begin
        req.addr = i_awaddr;
        req.id = int'(i_awid);
        req.len = int'(i_awlen);
        req.user = int'(i_awuser);
        req.due = 0;
        if (i_awsize != 3'd5 || i_awburst != 2'b01 || i_awcache != 4'b0011 || i_awlen != 8'd1) begin
          $display("ERROR mem: write 0x%010h len %0d size %0d burst %0d cache %04b, expected 1, 5, INCR, 0011",
                   i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache);
          errors++;
        end
        if (i_awaddr[4:0] != 5'd0 || (i_awaddr & 40'hFFF) + 64 > 4096) begin
          $display("ERROR mem: write address 0x%010h misaligned or crosses 4 KB", i_awaddr);
          errors++;
        end
        aw_queue.push_back(req);
        writes_of_user[req.user]++;
        write_bursts++;
      end

      // accept a write beat
      if (i_wvalid && o_wready) begin
        if (aw_queue.size() == 0) begin
          $display("ERROR mem: write data without a write address");
          errors++;
        end else begin
          addr = aw_queue[0].addr + longint'(w_beat) * BEAT_BYTES;
          resp = slr_tb_mem_pkg::resp_of(aw_queue[0].addr);
          if (write_trace > 0) begin
            write_trace--;
            $display("mem: write beat 0x%010h strb %08h resp %0d", addr, i_wstrb, resp);
          end
          if (resp == 2'b00) begin
            for (int b = 0; b < BEAT_BYTES; b++) begin
              if (i_wstrb[b]) begin
                slr_tb_mem_pkg::write8(addr + b, i_wdata[8*b+:8]);
                bytes_written++;
              end
            end
          end
          if (i_wlast != (w_beat == aw_queue[0].len)) begin
            $display("ERROR mem: WLAST %b on beat %0d of a %0d-beat write", i_wlast, w_beat,
                     aw_queue[0].len + 1);
            errors++;
          end
          if (i_wlast) begin
            req = aw_queue.pop_front();
            req.due = cycle + rand_range(b_lat_min, b_lat_max) +
                      slr_tb_mem_pkg::write_delay(req.addr);
            req.resp = resp;
            b_queue[req.id].push_back(req);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // complete a write response
      if (o_bvalid && i_bready) begin
        void'(b_queue[int'(o_bid)].pop_front());
      end
      if (!(o_bvalid && !i_bready)) begin
        candidates.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (b_queue[i].size() != 0 && b_queue[i][0].due <= cycle &&
              !slr_tb_mem_pkg::held(b_queue[i][0].addr)) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0 && !chance(b_gap_pct)) begin
          pick = candidates[rand32() % candidates.size()];
          o_bvalid <= 1'b1;
          o_bid <= 4'(pick);
          o_bresp <= b_queue[pick][0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // refill the read data credit
      if (r_rate != 0 && r_credit < 16 * 256) begin
        r_credit += r_rate;
      end

      o_arready <= !chance(ar_stall_pct);
      o_awready <= !chance(aw_stall_pct);
      // Hold WREADY until the burst's address has been taken, as AXI allows.
      o_wready <= (aw_queue.size() != 0) && !chance(w_stall_pct);
    end
  end

endmodule
