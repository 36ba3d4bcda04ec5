// AXI read master reset-value miter

module slr_miter_axi_rd
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
#(
    parameter int ID_LIST_DEPTH = 2,
    parameter int QUEUE_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input glb_cfg_t i_glb,
    input ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input logic [NUM_CTX-1:0] i_ctx_halted,
    input logic [2:0] i_req_valid,
    input rd_req_t [2:0] i_req,
    input logic [2:0] i_rsp_ready,
    input logic i_arready,
    input logic i_rvalid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic [1:0] i_rresp,
    input logic i_rlast
);

  typedef struct packed {
    logic [2:0] req_ready;
    logic [2:0] rsp_valid;
    rd_rsp_t rsp;
    logic arvalid;
    logic [ADDR_W-1:0] araddr;
    logic [AXI_ID_W-1:0] arid;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic [2:0] arprot;
    logic [3:0] arcache;
    logic [SID_W-1:0] aruser;
    logic rready;
    logic [NUM_CTX-1:0] ctx_rd_ok;
    logic [NUM_CTX-1:0] ctx_busy;
    logic [NUM_CTX-1:0] ctx_progress;
    logic [NUM_CTX-1:0] ctx_limited;
    logic [NUM_CTX-1:0] ctx_held;
    logic [NUM_CTX-1:0] ctx_bucket_held;
    logic err_valid;
    bus_err_t err;
    logic idle;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic started_r = 1'b0;
  logic [NUM_IDS-1:0][7:0] open_r;
  r_beat_t out_beat;
  r_beat_t skid_beat;

  // Build both copies with two reads per ID list and per context queue. The
  // owner of an ID is read only while its list holds a read, whatever the
  // depth, and the full depths leave PDR undecided.
  slr_axi_rd #(
      .ID_LIST_DEPTH(ID_LIST_DEPTH),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glb(i_glb),
      .i_ctx_cfg(i_ctx_cfg),
      .i_ctx_halted(i_ctx_halted),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_rsp_ready(i_rsp_ready),
      .i_arready(i_arready),
      .i_rvalid(i_rvalid),
      .i_rdata(i_rdata),
      .i_rid(i_rid),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .o_req_ready(gold.req_ready),
      .o_rsp_valid(gold.rsp_valid),
      .o_rsp(gold.rsp),
      .o_arvalid(gold.arvalid),
      .o_araddr(gold.araddr),
      .o_arid(gold.arid),
      .o_arlen(gold.arlen),
      .o_arsize(gold.arsize),
      .o_arburst(gold.arburst),
      .o_arprot(gold.arprot),
      .o_arcache(gold.arcache),
      .o_aruser(gold.aruser),
      .o_rready(gold.rready),
      .o_ctx_rd_ok(gold.ctx_rd_ok),
      .o_ctx_busy(gold.ctx_busy),
      .o_ctx_progress(gold.ctx_progress),
      .o_ctx_limited(gold.ctx_limited),
      .o_ctx_held(gold.ctx_held),
      .o_ctx_bucket_held(gold.ctx_bucket_held),
      .o_err_valid(gold.err_valid),
      .o_err(gold.err),
      .o_idle(gold.idle)
  );

  slr_axi_rd_gate #(
      .ID_LIST_DEPTH(ID_LIST_DEPTH),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glb(i_glb),
      .i_ctx_cfg(i_ctx_cfg),
      .i_ctx_halted(i_ctx_halted),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_rsp_ready(i_rsp_ready),
      .i_arready(i_arready),
      .i_rvalid(i_rvalid),
      .i_rdata(i_rdata),
      .i_rid(i_rid),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .o_req_ready(gate.req_ready),
      .o_rsp_valid(gate.rsp_valid),
      .o_rsp(gate.rsp),
      .o_arvalid(gate.arvalid),
      .o_araddr(gate.araddr),
      .o_arid(gate.arid),
      .o_arlen(gate.arlen),
      .o_arsize(gate.arsize),
      .o_arburst(gate.arburst),
      .o_arprot(gate.arprot),
      .o_arcache(gate.arcache),
      .o_aruser(gate.aruser),
      .o_rready(gate.rready),
      .o_ctx_rd_ok(gate.ctx_rd_ok),
      .o_ctx_busy(gate.ctx_busy),
      .o_ctx_progress(gate.ctx_progress),
      .o_ctx_limited(gate.ctx_limited),
      .o_ctx_held(gate.ctx_held),
      .o_ctx_bucket_held(gate.ctx_bucket_held),
      .o_err_valid(gate.err_valid),
      .o_err(gate.err),
      .o_idle(gate.idle)
  );

  // start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // count the bursts open on each ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        open_r[i] <= open_r[i]
            + 8'(gold.arvalid && i_arready && gold.arid == AXI_ID_W'(i))
            - 8'(i_rvalid && gold.rready && i_rlast && i_rid == AXI_ID_W'(i));
      end
    end
  end

  // Let the memory return beats only on IDs with a burst open, as AXI
  // requires of a slave.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_rvalid || open_r[i_rid] != '0);
  end

  // Give the induction its invariants. Every register of the two copies is
  // equal, except that the owner of an ID may differ while the ID has no read
  // in its list. Each list counts the bursts open at the port, the read in
  // the AR register and the last beats waiting in the R slice, and a beat
  // that is not last waits only for a burst still open or closed behind it.
  function automatic int last_beats(input r_beat_t out_beat, input logic out_valid,
                                    input r_beat_t skid_beat, input logic skid_valid,
                                    input int id);
    return int'(out_valid && out_beat.last && out_beat.id == AXI_ID_W'(id))
        + int'(skid_valid && skid_beat.last && skid_beat.id == AXI_ID_W'(id));
  endfunction

  assign out_beat  = r_beat_t'(u_gold.u_r_slice.out_data_r);
  assign skid_beat = r_beat_t'(u_gold.u_r_slice.skid_data_r);

  always_comb begin
    assert ({u_gold.ctx_cfg_r, u_gold.us_cycles_r, u_gold.us_cnt_r, u_gold.client_last_r,
             u_gold.ram_wptr_r, u_gold.ram_rptr_r, u_gold.ram_count_r, u_gold.refill_last_r,
             u_gold.refill_pending_r,
             u_gold.limited_r, u_gold.tokens_r, u_gold.out_cnt_r, u_gold.id_cnt_r,
             u_gold.id_wptr_r, u_gold.id_rptr_r, u_gold.track_r, u_gold.track_we_r,
             u_gold.track_id_r, u_gold.track_ptr_r, u_gold.track_entry_r, u_gold.err_seen_r,
             u_gold.share_r, u_gold.active_cnt_r, u_gold.active_r, u_gold.demand_cut_r, u_gold.demand_r, u_gold.extra_r, u_gold.scaled_r, u_gold.spare_cnt_r, u_gold.spare_r, u_gold.spare_step_r, u_gold.starved_r, u_gold.step_r, u_gold.top_cnt_r, u_gold.top_r, u_gold.top_step_r, u_gold.total_r,
             u_gold.lend_held_r, u_gold.lend_keep_r, u_gold.rt_last_r, u_gold.be_last_r,
             u_gold.ar_valid_r, u_gold.ar_addr_r, u_gold.ar_id_r, u_gold.ar_len_r,
             u_gold.ar_prot_r, u_gold.ar_user_r, u_gold.err_valid_r, u_gold.err_ctx_r,
             u_gold.err_resp_r, u_gold.progress_r, u_gold.u_r_slice.out_valid_r,
             u_gold.u_r_slice.out_data_r, u_gold.u_r_slice.skid_valid_r,
             u_gold.u_r_slice.skid_data_r, u_gold.u_queue_ram.g_flops.rdata_r,
             u_gold.u_addr_ram.g_flops.rdata_r} ==
            {u_gate.ctx_cfg_r, u_gate.us_cycles_r, u_gate.us_cnt_r, u_gate.client_last_r,
             u_gate.ram_wptr_r, u_gate.ram_rptr_r, u_gate.ram_count_r, u_gate.refill_last_r,
             u_gate.refill_pending_r,
             u_gate.limited_r, u_gate.tokens_r, u_gate.out_cnt_r, u_gate.id_cnt_r,
             u_gate.id_wptr_r, u_gate.id_rptr_r, u_gate.track_r, u_gate.track_we_r,
             u_gate.track_id_r, u_gate.track_ptr_r, u_gate.track_entry_r, u_gate.err_seen_r,
             u_gate.share_r, u_gate.active_cnt_r, u_gate.active_r, u_gate.demand_cut_r, u_gate.demand_r, u_gate.extra_r, u_gate.scaled_r, u_gate.spare_cnt_r, u_gate.spare_r, u_gate.spare_step_r, u_gate.starved_r, u_gate.step_r, u_gate.top_cnt_r, u_gate.top_r, u_gate.top_step_r, u_gate.total_r,
             u_gate.lend_held_r, u_gate.lend_keep_r, u_gate.rt_last_r, u_gate.be_last_r,
             u_gate.ar_valid_r, u_gate.ar_addr_r, u_gate.ar_id_r, u_gate.ar_len_r,
             u_gate.ar_prot_r, u_gate.ar_user_r, u_gate.err_valid_r, u_gate.err_ctx_r,
             u_gate.err_resp_r, u_gate.progress_r, u_gate.u_r_slice.out_valid_r,
             u_gate.u_r_slice.out_data_r, u_gate.u_r_slice.skid_valid_r,
             u_gate.u_r_slice.skid_data_r, u_gate.u_queue_ram.g_flops.rdata_r,
             u_gate.u_addr_ram.g_flops.rdata_r});
    assert (!u_gold.u_r_slice.skid_valid_r || u_gold.u_r_slice.out_valid_r);
    for (int i = 0; i < NUM_IDS; i++) begin
      int waiting;
      waiting = last_beats(out_beat, u_gold.u_r_slice.out_valid_r, skid_beat,
                           u_gold.u_r_slice.skid_valid_r, i);
      assert (u_gold.id_cnt_r[i] == '0 || u_gold.id_ctx_r[i] == u_gate.id_ctx_r[i]);
      assert (int'(u_gold.id_cnt_r[i]) == int'(open_r[i])
              + int'(u_gold.ar_valid_r && u_gold.ar_id_r == AXI_ID_W'(i)) + waiting);
    end
    assert (!u_gold.u_r_slice.out_valid_r || out_beat.last || open_r[out_beat.id] != '0
            || (u_gold.u_r_slice.skid_valid_r && skid_beat.last && skid_beat.id == out_beat.id));
    assert (!u_gold.u_r_slice.skid_valid_r || skid_beat.last || open_r[skid_beat.id] != '0);
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_front_check
    always_comb begin
      assert ({u_gold.g_front[c].u_front.mem_r, u_gold.g_front[c].u_front.wptr_r,
               u_gold.g_front[c].u_front.rptr_r, u_gold.g_front[c].u_front.count_r} ==
              {u_gate.g_front[c].u_front.mem_r, u_gate.g_front[c].u_front.wptr_r,
               u_gate.g_front[c].u_front.rptr_r, u_gate.g_front[c].u_front.count_r});
    end
  end

  for (genvar a = 0; a < NUM_CTX * QUEUE_DEPTH; a++) begin : g_queue_check
    always_comb begin
      assert (u_gold.u_queue_ram.g_flops.mem_r[a] == u_gate.u_queue_ram.g_flops.mem_r[a]);
    end
  end

  for (genvar a = 0; a < NUM_IDS * ID_LIST_DEPTH; a++) begin : g_addr_check
    always_comb begin
      assert (u_gold.u_addr_ram.g_flops.mem_r[a] == u_gate.u_addr_ram.g_flops.mem_r[a]);
    end
  end

  // The response bus is compared only while a client sees it valid.
  always_comb begin
    if (started_r) begin
      assert (gold.rsp_valid == gate.rsp_valid);
      assert (gold.rsp_valid == '0 || gold.rsp == gate.rsp);
      assert ({gold.req_ready, gold.arvalid, gold.araddr, gold.arid, gold.arlen, gold.arsize,
               gold.arburst, gold.arprot, gold.arcache, gold.aruser, gold.rready, gold.ctx_rd_ok,
               gold.ctx_busy, gold.ctx_progress, gold.ctx_limited, gold.ctx_held, gold.ctx_bucket_held, gold.err_valid, gold.err, gold.idle} ==
              {gate.req_ready, gate.arvalid, gate.araddr, gate.arid, gate.arlen, gate.arsize,
               gate.arburst, gate.arprot, gate.arcache, gate.aruser, gate.rready, gate.ctx_rd_ok,
               gate.ctx_busy, gate.ctx_progress, gate.ctx_limited, gate.ctx_held, gate.ctx_bucket_held, gate.err_valid, gate.err, gate.idle});
    end
  end

endmodule
