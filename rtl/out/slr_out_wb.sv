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
    output logic                      o_err_valid,
    output bus_err_t                  o_err,
    output logic                      o_idle
);

  localparam int PIX_STRB = TEXEL_W / 8;

  // quad intake
  logic     [                        1:0]                       in_scale;
  fmt_e                                                         in_fmt;
  logic     [                COORD_W-1:0]                       in_dst_w;
  logic     [                COORD_W-1:0]                       in_dst_h;
  logic                                                         in_image;
  logic                                                         row_end;
  logic                                                         completing;
  logic                                                         be_take;
  wb_quad_t                                                     in_words;
  logic     [                        2:0]                       in_col;
  logic     [          WB_PAIR_CNT_W-1:0]                       pairs_in_flight;

  // tile assembly banks, one per quad column
  logic     [             TILE_QUADS-1:0]                       bank_we;
  logic     [             TILE_QUADS-1:0][$bits(wb_quad_t)-1:0] bank_rdata;

  // row pair build
  logic                                                         s1_valid_r;
  wb_meta_t                                                     s1_meta_r;
  logic     [                COORD_W-1:0]                       s1_y_r;
  logic                                                         s2_valid_r;
  wb_meta_t                                                     s2_meta_r;
  logic     [              WB_PROD_W-1:0]                       s2_offset_r;
  wb_pair_t                                                     pair;
  logic     [                 ADDR_W-1:0]                       tile_base;

  // burst issue
  logic                                                         pair_push_ready;
  logic                                                         head_valid;
  wb_pair_t                                                     head;
  logic     [                        1:0]                       aw_idx_r;
  logic     [                        2:0]                       w_idx_r;
  logic     [                        1:0]                       bursts;
  logic                                                         aw_fire;
  logic                                                         w_fire;
  logic                                                         w_last_beat;
  logic                                                         pair_pop;
  logic                                                         head_drop;
  logic                                                         pair_leave;
  logic     [$clog2(WB_PAIR_DEPTH+1)-1:0]                       pair_count;

  // per-context accounting
  logic     [                NUM_CTX-1:0][        WB_OUT_W-1:0] out_cnt_r;
  logic     [                NUM_CTX-1:0][   WB_PAIR_CNT_W-1:0] pend_cnt_r;
  logic     [                NUM_CTX-1:0]                       eof_seen_r;
  logic     [                NUM_CTX-1:0]                       err_seen_r;
  logic     [                NUM_CTX-1:0]                       progress_r;
  logic     [                NUM_CTX-1:0]                       done;
  logic     [                NUM_CTX-1:0][        WB_PTR_W-1:0] addr_tail_r;
  logic     [                NUM_CTX-1:0][        WB_PTR_W-1:0] addr_head_r;
  logic                                                         b_fire;
  logic     [                  CTX_W-1:0]                       b_ctx;
  logic                                                         b_valid_r;
  logic     [                  CTX_W-1:0]                       b_ctx_r;
  logic     [                        1:0]                       b_resp_r;
  logic     [                 ADDR_W-1:0]                       b_addr;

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
  assign in_col = i_be.x[3:1];
  assign row_end = (in_col == 3'(TILE_QUADS - 1))
                   || ({1'b0, i_be.x} + (COORD_W + 1)'(2) >= {1'b0, in_dst_w});
  assign completing = in_image && row_end && !i_ctx_halted[i_be.ctx];

  // Take quads only while a whole row pair can still be queued, so a
  // completed row pair never waits on the bursts ahead of it.
  assign pairs_in_flight = WB_PAIR_CNT_W'(s1_valid_r) + WB_PAIR_CNT_W'(s2_valid_r) + pair_count;
  assign o_be_ready = i_rst_n && (pairs_in_flight < WB_PAIR_CNT_W'(WB_PAIR_DEPTH));
  assign be_take = i_be_valid && o_be_ready;

  // format the quad for its destination
  always_comb begin
    for (int p = 0; p < NUM_PIX; p++) begin
      in_words[p] = pack_texel(i_be.pix[p][PIX_W-1:0],
                               i_be.protect[p] && !i_ctx_cfg[i_be.ctx].secure, in_fmt);
    end
  end

  always_comb begin
    bank_we = '0;
    bank_we[in_col] = be_take && in_image && !i_ctx_halted[i_be.ctx];
  end

  for (genvar b = 0; b < TILE_QUADS; b++) begin : g_bank
    slr_ram_1r1w #(
        .DEPTH(NUM_CTX),
        .WIDTH($bits(wb_quad_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr(i_be.ctx),
        .i_wdata(in_words),
        .i_re   (s1_valid_r),
        .i_raddr(s1_meta_r.ctx),
        .o_rdata(bank_rdata[b])
    );
  end

  // read the completed row pair and scale its row address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= be_take && completing;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (be_take && completing) begin
      s1_meta_r.ctx <= i_be.ctx;
      s1_meta_r.x <= i_be.x;
      s1_y_r <= i_be.y;
      s1_meta_r.dst_w <= in_dst_w;
      s1_meta_r.two_rows <= ({1'b0, i_be.y} + (COORD_W + 1)'(1)) < {1'b0, in_dst_h};
      s1_meta_r.tile_end <= (i_be.y[3:1] == 3'(TILE_QUADS - 1))
                            || ({1'b0, i_be.y} + (COORD_W + 1)'(2) >= {1'b0, in_dst_h});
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
    for (int i = 0; i < TILE_PIX; i++) begin
      wb_quad_t quad;
      quad = bank_rdata[i/2];
      pair.pix_mask[i] = ({s2_meta_r.x[COORD_W-1:4], 4'(i)} < s2_meta_r.dst_w);
      pair.data[i/8][(i%8)*TEXEL_W+:TEXEL_W] = quad[i%2];
      pair.data[2+i/8][(i%8)*TEXEL_W+:TEXEL_W] = quad[2+i%2];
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

  // Send a burst's data only after its address has gone, and hold an
  // address while its context has every response slot in use. A halted
  // context gets no new address, and its row pair leaves the queue once the
  // data of its addressed bursts is out, so it cannot block the other
  // contexts or the filter.
  assign bursts = head.two_rows ? 2'd2 : 2'd1;
  assign o_awvalid = i_rst_n && head_valid && (aw_idx_r < bursts)
                     && (out_cnt_r[head.ctx] < WB_OUT_W'(WB_MAX_OUT)) && !i_ctx_halted[head.ctx];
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
  assign head_drop = head_valid && i_ctx_halted[head.ctx] && (w_idx_r == {aw_idx_r, 1'b0})
                     && (aw_idx_r < bursts);
  assign pair_pop = w_fire && w_last_beat;
  assign pair_leave = pair_pop || head_drop;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      o_wstrb[i*PIX_STRB+:PIX_STRB] = {PIX_STRB{head.pix_mask[8*int'(w_idx_r[0])+i]}};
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cnt_r <= '0;
      eof_seen_r <= '0;
      err_seen_r <= '0;
      progress_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic mine;
        logic gone;
        mine = be_take && (i_be.ctx == CTX_W'(c));
        gone = pair_leave && (head.ctx == CTX_W'(c));
        pend_cnt_r[c] <= pend_cnt_r[c] + WB_PAIR_CNT_W'(mine && completing) - WB_PAIR_CNT_W'(gone);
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
  a_be_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_be_valid && !o_be_ready) |=> (i_be_valid && $stable(
      i_be
  )));
`endif

endmodule
