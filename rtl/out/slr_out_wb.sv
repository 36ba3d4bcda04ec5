// Writeback write master

module slr_out_wb
  import slr_pkg::*;
  import slr_out_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [   COORD_W-1:0] i_width,
    input  logic     [   COORD_W-1:0] i_height,
    input  ctx_cfg_t [   NUM_CTX-1:0] i_ctx_cfg,
    input  job_t     [   NUM_CTX-1:0] i_job,
    input  logic     [   NUM_CTX-1:0] i_ctx_halted,
    input  logic                      i_be_valid,
    output logic                      o_be_ready,
    input  be_quad_t                  i_be,
    output logic                      o_awvalid,
    input  logic                      i_awready,
    output logic     [    ADDR_W-1:0] o_awaddr,
    output logic     [  AXI_ID_W-1:0] o_awid,
    output logic     [           7:0] o_awlen,
    output logic     [           2:0] o_awsize,
    output logic     [           1:0] o_awburst,
    output logic     [           2:0] o_awprot,
    output logic     [           3:0] o_awcache,
    output logic     [     SID_W-1:0] o_awuser,
    output logic                      o_wvalid,
    input  logic                      i_wready,
    output logic     [AXI_DATA_W-1:0] o_wdata,
    output logic     [AXI_STRB_W-1:0] o_wstrb,
    output logic                      o_wlast,
    input  logic                      i_bvalid,
    output logic                      o_bready,
    input  logic     [  AXI_ID_W-1:0] i_bid,
    input  logic     [           1:0] i_bresp,
    output logic     [   NUM_CTX-1:0] o_job_done,
    output logic     [   NUM_CTX-1:0] o_job_progress,
    output logic     [   NUM_CTX-1:0] o_ctx_busy,
    output logic     [   NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] o_stage_free,
    output logic                      o_err_valid,
    output bus_err_t                  o_err,
    output logic                      o_idle
);

  localparam int PIX_STRB = TEXEL_W / 8;
  localparam int STAGE_ADDR_W = CTX_W + WB_STAGE_IDX_W - 1;
  localparam int ENTRY_W = $bits(wb_entry_t);
  localparam int ROOM_W = WB_OUT_W + 1;

  // quad intake
  logic      [                 1:0]                       in_scale;
  fmt_e                                                   in_fmt;
  logic      [         COORD_W-1:0]                       in_dst_w;
  logic      [         COORD_W-1:0]                       in_dst_h;
  logic                                                   in_image;
  logic                                                   row_end;
  logic                                                   be_take;
  logic                                                   in_keep;
  logic                                                   completing;
  wb_entry_t                                              in_entry;

  // staging queues, even and odd entries in separate banks
  logic      [         NUM_CTX-1:0][  WB_STAGE_CNT_W-1:0] tail_r;
  logic      [         NUM_CTX-1:0][  WB_STAGE_CNT_W-1:0] head_r;
  logic      [         NUM_CTX-1:0][  WB_STAGE_CNT_W-1:0] used;
  logic      [         NUM_CTX-1:0]                       flush;
  logic      [         NUM_CTX-1:0][ WB_STAGE_FREE_W-1:0] free_r;
  logic      [         NUM_CTX-1:0][       WB_PEND_W-1:0] staged_r;
  logic      [                 1:0]                       bank_we;
  logic      [  WB_STAGE_IDX_W-1:0]                       rd_index;
  logic      [  WB_STAGE_IDX_W-2:0]                       rd_even_row;
  logic      [                 1:0][    STAGE_ADDR_W-1:0] bank_raddr;
  logic      [                 1:0][         ENTRY_W-1:0] bank_rdata;

  // row pair loader
  logic                                                   ld_active_r;
  logic      [           CTX_W-1:0]                       ld_ctx_r;
  logic      [  WB_STAGE_CNT_W-1:0]                       ld_ptr_r;
  logic                                                   ld_first_r;
  logic      [           CTX_W-1:0]                       ld_rr_r;
  logic      [        WB_BEATS-1:0][      AXI_DATA_W-1:0] ld_data_r;
  logic      [        WB_BEATS-1:0][      AXI_DATA_W-1:0] ld_merged;
  logic                                                   rd_valid_r;
  logic                                                   rd_odd_r;
  wb_entry_t                                              rd_first;
  wb_entry_t                                              rd_second;
  logic      [         COORD_W-1:0]                       rd_last_x;
  logic      [         COORD_W-1:0]                       rd_last_y;
  logic      [                 1:0]                       rd_count;
  logic                                                   ld_abort;
  logic                                                   ld_finish;
  logic                                                   ld_read;
  logic      [         NUM_CTX-1:0]                       can_load;
  logic                                                   pick;
  logic      [           CTX_W-1:0]                       pick_ctx;
  logic      [         COORD_W-1:0]                       ld_dst_w;
  logic      [         COORD_W-1:0]                       ld_dst_h;

  // row pair build
  logic                                                   s1_valid_r;
  wb_meta_t                                               s1_meta_r;
  logic      [         COORD_W-1:0]                       s1_y_r;
  logic                                                   s2_valid_r;
  wb_meta_t                                               s2_meta_r;
  logic      [       WB_PROD_W-1:0]                       s2_offset_r;
  wb_pair_t                                               pair;
  logic      [          ADDR_W-1:0]                       tile_base;

  // burst issue
  logic                                                   pair_push_ready;
  logic                                                   head_valid;
  wb_pair_t                                               head;
  logic      [                 1:0]                       aw_idx_r;
  logic      [                 2:0]                       w_idx_r;
  logic      [                 1:0]                       bursts;
  logic                                                   aw_fire;
  logic                                                   aw_shown_r;
  logic                                                   w_fire;
  logic                                                   w_last_beat;
  logic                                                   pair_pop;
  logic                                                   head_drop;
  logic                                                   pair_leave;
  logic      [   WB_PAIR_CNT_W-1:0]                       pair_count;
  logic      [   WB_PAIR_CNT_W-1:0]                       pairs_in_flight;

  // per-context accounting
  logic      [         NUM_CTX-1:0][        WB_OUT_W-1:0] out_cnt_r;
  logic      [         NUM_CTX-1:0][        WB_OUT_W-1:0] resv_r;
  logic      [         NUM_CTX-1:0][       WB_PEND_W-1:0] pend_cnt_r;
  logic      [         NUM_CTX-1:0]                       eof_seen_r;
  logic      [         NUM_CTX-1:0]                       err_seen_r;
  logic      [         NUM_CTX-1:0]                       progress_r;
  logic      [         NUM_CTX-1:0]                       done;
  logic      [         NUM_CTX-1:0][        WB_PTR_W-1:0] addr_tail_r;
  logic      [         NUM_CTX-1:0][        WB_PTR_W-1:0] addr_head_r;
  logic                                                   b_fire;
  logic      [           CTX_W-1:0]                       b_ctx;
  logic                                                   b_valid_r;
  logic      [           CTX_W-1:0]                       b_ctx_r;
  logic      [                 1:0]                       b_resp_r;
  logic      [          ADDR_W-1:0]                       b_addr;

  function automatic logic [TEXEL_W-1:0] pack_texel(logic [PIX_W-1:0] rgb, logic blank, fmt_e fmt);
    logic [CH_W-1:0] red;
    logic [CH_W-1:0] green;
    logic [CH_W-1:0] blue;
    red   = rgb[0*CH_W+:CH_W];
    green = rgb[1*CH_W+:CH_W];
    blue  = rgb[2*CH_W+:CH_W];
    if (blank) begin
      red   = '0;
      green = '0;
      blue  = '0;
    end
    if (fmt == FMT_RGB10A2) begin
      return {2'b11, blue, green, red};
    end else begin
      return {8'hff, blue[CH_W-1-:8], green[CH_W-1-:8], red[CH_W-1-:8]};
    end
  endfunction

  // destination geometry of the quad's job
  assign in_scale = i_job[i_be.ctx].scale;
  assign in_fmt = i_job[i_be.ctx].fmt;
  assign in_dst_w = i_width >> in_scale;
  assign in_dst_h = i_height >> in_scale;
  assign in_image = (i_be.x < in_dst_w) && (i_be.y < in_dst_h);
  assign row_end = (i_be.x[3:1] == 3'(TILE_QUADS - 1))
                   || ({1'b0, i_be.x} + (COORD_W + 1)'(2) >= {1'b0, in_dst_w});

  // The scheduler issues a writeback quad only with a staging entry kept for
  // it, so the output takes every quad in the cycle it is offered.
  assign o_be_ready = i_rst_n;
  assign be_take = i_be_valid && o_be_ready;
  assign in_keep = be_take && in_image && !i_ctx_halted[i_be.ctx] && i_job[i_be.ctx].valid;
  assign completing = in_keep && row_end;

  // format the quad for its destination
  always_comb begin
    in_entry.row_end = row_end;
    in_entry.x = i_be.x;
    in_entry.y = i_be.y;
    for (int p = 0; p < NUM_PIX; p++) begin
      in_entry.words[p] = pack_texel(i_be.pix[p][PIX_W-1:0],
                                     i_be.protect[p] && !i_ctx_cfg[i_be.ctx].secure, in_fmt);
    end
  end

  // staging queue fill and hold
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      used[c]  = tail_r[c] - head_r[c];
      flush[c] = i_ctx_halted[c] || !i_job[c].valid;
    end
  end

  // return the staging entries freed in this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [WB_STAGE_FREE_W-1:0] freed;
        freed = WB_STAGE_FREE_W'(be_take && !in_keep && (i_be.ctx == CTX_W'(c)));
        if (flush[c]) begin
          freed = freed + WB_STAGE_FREE_W'(int'(used[c]));
        end else if (rd_valid_r && (ld_ctx_r == CTX_W'(c))) begin
          freed = freed + WB_STAGE_FREE_W'(rd_count);
        end
        free_r[c] <= freed;
      end
    end
  end

  assign o_stage_free = free_r;

  // write the quad at its context's tail
  always_comb begin
    bank_we = '0;
    bank_we[tail_r[i_be.ctx][0]] = in_keep;
  end

  // read two entries from the loader's position
  assign rd_index = ld_ptr_r[WB_STAGE_IDX_W-1:0];
  assign rd_even_row = rd_index[WB_STAGE_IDX_W-1:1] + (WB_STAGE_IDX_W - 1)'(rd_index[0]);
  assign bank_raddr[0] = {ld_ctx_r, rd_even_row};
  assign bank_raddr[1] = {ld_ctx_r, rd_index[WB_STAGE_IDX_W-1:1]};

  for (genvar b = 0; b < 2; b++) begin : g_stage
    slr_ram_1r1w #(
        .DEPTH(NUM_CTX * WB_STAGE_ROWS),
        .WIDTH(ENTRY_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr({i_be.ctx, tail_r[i_be.ctx][WB_STAGE_IDX_W-1:1]}),
        .i_wdata(in_entry),
        .i_re   (ld_read),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // order the two entries read
  assign rd_first = wb_entry_t'(bank_rdata[rd_odd_r]);
  assign rd_second = wb_entry_t'(bank_rdata[!rd_odd_r]);
  assign rd_count = rd_first.row_end ? 2'd1 : 2'd2;
  assign rd_last_x = rd_first.row_end ? rd_first.x : rd_second.x;
  assign rd_last_y = rd_first.row_end ? rd_first.y : rd_second.y;

  // A read runs one step ahead, so the entries after a row pair's last quad
  // are read and dropped.
  assign ld_abort = ld_active_r && flush[ld_ctx_r];
  assign ld_finish = rd_valid_r && !ld_abort && (rd_first.row_end || rd_second.row_end);
  assign ld_read = ld_active_r && !ld_abort && !ld_finish;

  // pick a context with a whole row pair and room under its write cap
  assign pairs_in_flight = WB_PAIR_CNT_W'(s1_valid_r) + WB_PAIR_CNT_W'(s2_valid_r) + pair_count;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      can_load[c] = (staged_r[c] != '0) && !flush[c]
                    && (ROOM_W'(out_cnt_r[c]) + ROOM_W'(resv_r[c]) + ROOM_W'(2)
                        <= ROOM_W'(WB_MAX_OUT));
    end
    pick = 1'b0;
    pick_ctx = ld_rr_r;
    for (int k = 1; k <= NUM_CTX; k++) begin
      logic [CTX_W-1:0] c;
      c = ld_rr_r + CTX_W'(k);
      if (!pick && can_load[c]) begin
        pick = 1'b1;
        pick_ctx = c;
      end
    end
    pick = pick && i_rst_n && !ld_active_r && (pairs_in_flight < WB_PAIR_CNT_W'(WB_PAIR_DEPTH));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_active_r <= 1'b0;
      ld_ctx_r <= '0;
      ld_ptr_r <= '0;
      ld_first_r <= 1'b0;
      ld_rr_r <= '0;
      rd_valid_r <= 1'b0;
      rd_odd_r <= 1'b0;
    end else begin
      rd_valid_r <= ld_read;
      if (ld_read) begin
        rd_odd_r <= rd_index[0];
        ld_ptr_r <= ld_ptr_r + WB_STAGE_CNT_W'(2);
      end
      if (rd_valid_r) begin
        ld_first_r <= 1'b0;
      end
      if (ld_finish || ld_abort) begin
        ld_active_r <= 1'b0;
      end else if (pick) begin
        ld_active_r <= 1'b1;
        ld_ctx_r <= pick_ctx;
        ld_ptr_r <= head_r[pick_ctx];
        ld_first_r <= 1'b1;
        ld_rr_r <= pick_ctx;
      end
    end
  end

  // place a quad in the row pair by its quad column
  function automatic logic [WB_BEATS-1:0][AXI_DATA_W-1:0] place_quad(
      logic [WB_BEATS-1:0][AXI_DATA_W-1:0] data, logic [2:0] column, wb_quad_t words);
    for (int q = 0; q < TILE_QUADS; q++) begin
      if (column == 3'(q)) begin
        data[q/4][(2*q%8)*TEXEL_W+:2*TEXEL_W] = {words[1], words[0]};
        data[2+q/4][(2*q%8)*TEXEL_W+:2*TEXEL_W] = {words[3], words[2]};
      end
    end
    return data;
  endfunction

  // merge the quads read into the row pair
  always_comb begin
    ld_merged = place_quad(ld_first_r ? '0 : ld_data_r, rd_first.x[3:1], rd_first.words);
    if (!rd_first.row_end) begin
      ld_merged = place_quad(ld_merged, rd_second.x[3:1], rd_second.words);
    end
  end

  // The loaded row pair stays in place for the two build stages, because the
  // next load returns its first quads no earlier than that.
  always_ff @(posedge i_clk) begin
    if (rd_valid_r && !ld_abort) begin
      ld_data_r <= ld_merged;
    end
  end

  // advance the queue heads, drop a flushed queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (in_keep && (i_be.ctx == CTX_W'(c))) begin
          tail_r[c] <= tail_r[c] + WB_STAGE_CNT_W'(1);
        end
        if (flush[c]) begin
          head_r[c] <= tail_r[c];
        end else if (rd_valid_r && (ld_ctx_r == CTX_W'(c))) begin
          head_r[c] <= head_r[c] + WB_STAGE_CNT_W'(rd_count);
        end
      end
    end
  end

  // read the completed row pair and scale its row address
  assign ld_dst_w = i_width >> i_job[ld_ctx_r].scale;
  assign ld_dst_h = i_height >> i_job[ld_ctx_r].scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= ld_finish;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_finish) begin
      s1_meta_r.ctx <= ld_ctx_r;
      s1_meta_r.x <= rd_last_x;
      s1_y_r <= rd_last_y;
      s1_meta_r.dst_w <= ld_dst_w;
      s1_meta_r.two_rows <= ({1'b0, rd_last_y} + (COORD_W + 1)'(1)) < {1'b0, ld_dst_h};
      s1_meta_r.tile_end <= (rd_last_y[3:1] == 3'(TILE_QUADS - 1))
                            || ({1'b0, rd_last_y} + (COORD_W + 1)'(2) >= {1'b0, ld_dst_h});
    end
    if (s1_valid_r) begin
      s2_meta_r   <= s1_meta_r;
      s2_offset_r <= WB_PROD_W'(s1_y_r) * WB_PROD_W'(i_job[s1_meta_r.ctx].pitch);
    end
  end

  // lay the row pair out as four beats
  assign tile_base = i_job[s2_meta_r.ctx].dst + ADDR_W'(s2_offset_r)
                     + ADDR_W'({s2_meta_r.x[COORD_W-1:4], 6'b0});

  always_comb begin
    pair = '0;
    pair.ctx = s2_meta_r.ctx;
    pair.addr0 = tile_base;
    pair.addr1 = tile_base + ADDR_W'(i_job[s2_meta_r.ctx].pitch);
    pair.two_rows = s2_meta_r.two_rows;
    pair.tile_end = s2_meta_r.tile_end;
    pair.data = ld_data_r;
    for (int i = 0; i < TILE_PIX; i++) begin
      pair.pix_mask[i] = ({s2_meta_r.x[COORD_W-1:4], 4'(i)} < s2_meta_r.dst_w);
    end
  end

  slr_fifo #(
      .DEPTH(WB_PAIR_DEPTH),
      .WIDTH($bits(wb_pair_t))
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r),
      .o_ready(pair_push_ready),
      .i_data (pair),
      .o_valid(head_valid),
      .i_ready(pair_leave),
      .o_data (head),
      .o_count(pair_count)
  );

  // Send a burst's data only after its address has gone. Both bursts were
  // reserved under the write cap when the row pair was loaded, so an address
  // never waits for responses. A halted context gets no new address, and its
  // row pair leaves the queue once the data of its addressed bursts is out.
  // An address shown before the halt is held until taken, as AXI4 requires,
  // and its data then goes out too.
  assign bursts = head.two_rows ? 2'd2 : 2'd1;
  assign o_awvalid = i_rst_n && head_valid && (aw_idx_r < bursts)
                     && (!i_ctx_halted[head.ctx] || aw_shown_r);
  assign o_awaddr = aw_idx_r[0] ? head.addr1 : head.addr0;
  assign o_awid = AXI_ID_W'(head.ctx);
  assign o_awlen = 8'd1;
  assign o_awsize = 3'd5;
  assign o_awburst = 2'b01;
  assign o_awprot = i_ctx_cfg[head.ctx].prot;
  assign o_awcache = 4'b0011;
  assign o_awuser = i_ctx_cfg[head.ctx].sid;
  assign aw_fire = o_awvalid && i_awready;

  assign o_wvalid = i_rst_n && head_valid && ({1'b0, w_idx_r[2:1]} < {1'b0, aw_idx_r});
  assign o_wdata = head.data[w_idx_r[1:0]];
  assign o_wlast = w_idx_r[0];
  assign w_fire = o_wvalid && i_wready;
  assign w_last_beat = (w_idx_r == {bursts, 1'b0} - 3'd1);
  assign head_drop = head_valid && i_ctx_halted[head.ctx] && !aw_shown_r
                     && (w_idx_r == {aw_idx_r, 1'b0}) && (aw_idx_r < bursts);
  assign pair_pop = w_fire && w_last_beat;
  assign pair_leave = pair_pop || head_drop;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      o_wstrb[i*PIX_STRB+:PIX_STRB] = {PIX_STRB{head.pix_mask[8*int'(w_idx_r[0])+i]}};
    end
  end

  // remember an address shown and not yet taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_shown_r <= 1'b0;
    end else begin
      aw_shown_r <= o_awvalid && !i_awready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_idx_r <= '0;
      w_idx_r  <= '0;
    end else begin
      if (pair_leave) begin
        aw_idx_r <= '0;
        w_idx_r  <= '0;
      end else begin
        if (aw_fire) begin
          aw_idx_r <= aw_idx_r + 2'd1;
        end
        if (w_fire) begin
          w_idx_r <= w_idx_r + 3'd1;
        end
      end
    end
  end

  // addresses of outstanding bursts, in response order per context
  assign o_bready = i_rst_n;
  assign b_fire = i_bvalid && o_bready;
  assign b_ctx = i_bid[CTX_W-1:0];

  slr_ram_1r1w #(
      .DEPTH(NUM_CTX * WB_MAX_OUT),
      .WIDTH(ADDR_W)
  ) u_addr (
      .i_clk  (i_clk),
      .i_we   (aw_fire),
      .i_waddr({head.ctx, addr_tail_r[head.ctx]}),
      .i_wdata(o_awaddr),
      .i_re   (b_fire),
      .i_raddr({b_ctx, addr_head_r[b_ctx]}),
      .o_rdata(b_addr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_tail_r <= '0;
      addr_head_r <= '0;
      out_cnt_r   <= '0;
      b_valid_r   <= 1'b0;
    end else begin
      b_valid_r <= b_fire;
      for (int c = 0; c < NUM_CTX; c++) begin
        logic inc;
        logic dec;
        inc = aw_fire && (head.ctx == CTX_W'(c));
        dec = b_fire && (b_ctx == CTX_W'(c));
        if (inc) begin
          addr_tail_r[c] <= addr_tail_r[c] + WB_PTR_W'(1);
        end
        if (dec) begin
          addr_head_r[c] <= addr_head_r[c] + WB_PTR_W'(1);
        end
        out_cnt_r[c] <= out_cnt_r[c] + WB_OUT_W'(inc) - WB_OUT_W'(dec);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      b_ctx_r  <= b_ctx;
      b_resp_r <= i_bresp;
    end
  end

  assign o_err_valid = b_valid_r && b_resp_r[1];
  assign o_err.ctx   = b_ctx_r;
  assign o_err.resp  = axi_resp_e'(b_resp_r);
  assign o_err.addr  = b_addr;

  // Complete a job once its last quad is out and answered, unless a response
  // failed. A failed job is left to the fault, and its state clears when the
  // job is no longer valid.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      done[c] = eof_seen_r[c] && !err_seen_r[c] && (pend_cnt_r[c] == '0) && (out_cnt_r[c] == '0);
    end
  end

  // count row pairs from intake to leaving, and bursts reserved but not sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cnt_r <= '0;
      staged_r <= '0;
      resv_r <= '0;
      eof_seen_r <= '0;
      err_seen_r <= '0;
      progress_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic mine;
        logic gone;
        logic loaded;
        logic aborted;
        logic [WB_PEND_W-1:0] pend;
        logic [WB_OUT_W-1:0] resv;
        mine = be_take && (i_be.ctx == CTX_W'(c));
        gone = pair_leave && (head.ctx == CTX_W'(c));
        loaded = pick && (pick_ctx == CTX_W'(c));
        aborted = ld_abort && (ld_ctx_r == CTX_W'(c));

        pend = pend_cnt_r[c] + WB_PEND_W'(mine && completing) - WB_PEND_W'(gone)
               - WB_PEND_W'(aborted);
        if (flush[c]) begin
          pend = pend - staged_r[c];
          staged_r[c] <= '0;
        end else begin
          staged_r[c] <= staged_r[c] + WB_PEND_W'(mine && completing) - WB_PEND_W'(loaded);
        end
        pend_cnt_r[c] <= pend;

        resv = resv_r[c];
        if (loaded) begin
          resv = resv + WB_OUT_W'(2);
        end
        if (aborted) begin
          resv = resv - WB_OUT_W'(2);
        end
        if (aw_fire && (head.ctx == CTX_W'(c))) begin
          resv = resv - WB_OUT_W'(1);
        end
        if (gone) begin
          resv = resv - WB_OUT_W'(2'd2 - aw_idx_r);
        end
        resv_r[c] <= resv;

        progress_r[c] <= gone && head.tile_end;
        if (!i_job[c].valid || done[c]) begin
          eof_seen_r[c] <= 1'b0;
        end else if (mine && i_be.eof) begin
          eof_seen_r[c] <= 1'b1;
        end
        if (!i_job[c].valid) begin
          err_seen_r[c] <= 1'b0;
        end else if (b_fire && (b_ctx == CTX_W'(c)) && i_bresp[1]) begin
          err_seen_r[c] <= 1'b1;
        end
      end
    end
  end

  assign o_job_done = done;
  assign o_job_progress = progress_r;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (pend_cnt_r[c] != '0) || (out_cnt_r[c] != '0);
    end
  end

  assign o_idle = (pend_cnt_r == '0) && (out_cnt_r == '0);

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_awvalid || o_wvalid || o_bready || o_be_ready));
  a_pair_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> pair_push_ready);
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_keep |-> (int'(used[i_be.ctx]) < WB_STAGE_QUADS));
  a_pair_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !rd_valid_r);
  a_finish_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> ld_active_r);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awid
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  )));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_fire |-> ((i_bid[AXI_ID_W-1:CTX_W] == '0) && (out_cnt_r[b_ctx] != '0)));
  a_out_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> (out_cnt_r[head.ctx] < WB_OUT_W'(WB_MAX_OUT)));
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_check
    a_used_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(used[c]) <= WB_STAGE_QUADS);
    a_cap_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(out_cnt_r[c]) + int'(resv_r[c]) <= WB_MAX_OUT);
  end
  a_be_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_be_valid && !o_be_ready) |=> (i_be_valid && $stable(
      i_be
  )));
`endif

endmodule
