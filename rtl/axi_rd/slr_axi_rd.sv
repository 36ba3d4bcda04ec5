// AXI4 read master

module slr_axi_rd
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
#(
    parameter int ID_LIST_DEPTH = ID_DEPTH,
    parameter int QUEUE_DEPTH   = CTX_RAM_DEPTH
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the microsecond length is used. Reads of a halted context still
    // go out and retire, so the context drains, and its clients drop them.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                  i_glb,
    input  ctx_cfg_t [   NUM_CTX-1:0] i_ctx_cfg,
    input  logic     [   NUM_CTX-1:0] i_ctx_halted,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           2:0] i_req_valid,
    output logic     [           2:0] o_req_ready,
    input  rd_req_t  [           2:0] i_req,
    output logic     [           2:0] o_rsp_valid,
    input  logic     [           2:0] i_rsp_ready,
    output rd_rsp_t                   o_rsp,
    output logic                      o_arvalid,
    input  logic                      i_arready,
    output logic     [    ADDR_W-1:0] o_araddr,
    output logic     [  AXI_ID_W-1:0] o_arid,
    output logic     [           7:0] o_arlen,
    output logic     [           2:0] o_arsize,
    output logic     [           1:0] o_arburst,
    output logic     [           2:0] o_arprot,
    output logic     [           3:0] o_arcache,
    output logic     [     SID_W-1:0] o_aruser,
    input  logic                      i_rvalid,
    output logic                      o_rready,
    input  logic     [AXI_DATA_W-1:0] i_rdata,
    input  logic     [  AXI_ID_W-1:0] i_rid,
    input  logic     [           1:0] i_rresp,
    input  logic                      i_rlast,
    output logic     [   NUM_CTX-1:0] o_ctx_rd_ok,
    output logic     [   NUM_CTX-1:0] o_ctx_busy,
    output logic     [   NUM_CTX-1:0] o_ctx_progress,
    output logic     [   NUM_CTX-1:0] o_ctx_limited,
    output logic     [   NUM_CTX-1:0] o_ctx_held,
    output logic     [   NUM_CTX-1:0] o_ctx_bucket_held,
    output logic                      o_err_valid,
    output bus_err_t                  o_err,
    output logic                      o_idle
);

  localparam int LIST_PTR_W = $clog2(ID_LIST_DEPTH);
  localparam int LIST_CNT_W = $clog2(ID_LIST_DEPTH + 1);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int DEMAND_W = $clog2((1 << OUT_CNT_W) + QUEUE_DEPTH + FRONT_DEPTH + 2);
  localparam int TOTAL_W = DEMAND_W + CTX_W;
  localparam int SPARE_W = $clog2(NUM_LEND_IDS);
  localparam int SCALED_W = DEMAND_W + SPARE_W;
  localparam int STEP_W = TOTAL_W + SPARE_W;

  // configuration copies, of which the issue logic reads some fields
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_cfg_t  [     NUM_CTX-1:0]                    ctx_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    US_CNT_W-1:0]                    us_cycles_r;

  // microsecond tick
  logic      [    US_CNT_W-1:0]                    us_cnt_r;
  logic                                            us_tick;

  // client intake
  logic      [ NUM_CLIENTS-1:0]                    client_ok;
  logic      [    CLIENT_W-1:0]                    client_last_r;
  logic                                            intake;
  logic      [    CLIENT_W-1:0]                    intake_client;
  logic      [       CTX_W-1:0]                    intake_ctx;
  ctx_req_t                                        intake_entry;

  // per-context request queues
  logic      [     NUM_CTX-1:0]                    q_push_ready;
  logic      [     NUM_CTX-1:0]                    q_valid;
  logic      [     NUM_CTX-1:0]                    q_pop;
  ctx_req_t  [     NUM_CTX-1:0]                    q_head;
  logic      [     NUM_CTX-1:0]                    q_empty;
  logic      [     NUM_CTX-1:0]                    front_push;
  ctx_req_t  [     NUM_CTX-1:0]                    front_data;
  logic      [     NUM_CTX-1:0][  FRONT_CNT_W-1:0] front_count;
  logic      [     NUM_CTX-1:0]                    direct;
  logic      [     NUM_CTX-1:0]                    ram_push;
  logic      [     NUM_CTX-1:0][  QUEUE_PTR_W-1:0] ram_wptr_r;
  logic      [     NUM_CTX-1:0][  QUEUE_PTR_W-1:0] ram_rptr_r;
  logic      [     NUM_CTX-1:0][  QUEUE_CNT_W-1:0] ram_count_r;
  logic      [     NUM_CTX-1:0]                    refill_want;
  logic      [     NUM_CTX-1:0]                    refill_rt;
  logic                                            refill;
  logic      [       CTX_W-1:0]                    refill_ctx;
  logic      [       CTX_W-1:0]                    refill_last_r;
  logic      [     NUM_CTX-1:0]                    refill_pending_r;
  ctx_req_t                                        ram_rdata;
  logic      [     NUM_CTX-1:0]                    limited_r;
  logic      [     NUM_CTX-1:0]                    held_r;
  logic      [     NUM_CTX-1:0]                    bucket_held_r;

  // regulator
  logic      [     NUM_CTX-1:0][      TOKEN_W-1:0] tokens_r;
  logic      [     NUM_CTX-1:0][      TOKEN_W-1:0] tokens_nxt;
  logic      [     NUM_CTX-1:0][    OUT_CNT_W-1:0] out_cnt_r;
  logic      [     NUM_CTX-1:0][    OUT_CNT_W-1:0] out_cnt_nxt;
  logic      [     NUM_CTX-1:0][ READ_BYTES_W-1:0] head_bytes;
  logic      [     NUM_CTX-1:0]                    bucket_ok;
  logic      [     NUM_CTX-1:0]                    cap_ok;

  // ID tracker
  logic      [     NUM_IDS-1:0][   LIST_CNT_W-1:0] id_cnt_r;
  logic      [     NUM_IDS-1:0][   LIST_CNT_W-1:0] id_cnt_nxt;
  logic      [     NUM_IDS-1:0][        CTX_W-1:0] id_ctx_r;
  logic      [     NUM_IDS-1:0][   LIST_PTR_W-1:0] id_wptr_r;
  logic      [     NUM_IDS-1:0][   LIST_PTR_W-1:0] id_rptr_r;
  track_t    [     NUM_IDS-1:0][ID_LIST_DEPTH-1:0] track_r;
  logic                                            track_we_r;
  logic      [    AXI_ID_W-1:0]                    track_id_r;
  logic      [  LIST_PTR_W-1:0]                    track_ptr_r;
  track_t                                          track_entry_r;
  logic      [     NUM_IDS-1:0]                    err_seen_r;
  logic      [     NUM_CTX-1:0]                    id_ok;
  logic      [     NUM_CTX-1:0][     AXI_ID_W-1:0] best_id;
  logic      [     NUM_CTX-1:0][       LEND_W-1:0] lend_held_r;
  logic      [     NUM_CTX-1:0][ NUM_LEND_IDS-1:0] lend_keep_r;
  logic                                            lend_take;
  logic                                            lend_give;

  // lendable ID shares
  logic      [     NUM_CTX-1:0][     DEMAND_W-1:0] demand;
  logic      [     NUM_CTX-1:0][     DEMAND_W-1:0] demand_r;
  logic      [     NUM_CTX-1:0][     DEMAND_W-1:0] demand_cut_r;
  logic      [     TOTAL_W-1:0]                    total;
  logic      [     TOTAL_W-1:0]                    total_r;
  logic      [     SPARE_W-1:0]                    spare;
  logic      [     SPARE_W-1:0]                    spare_r;
  logic      [     SPARE_W-1:0]                    spare_step_r;
  logic      [     SPARE_W-1:0]                    spare_cnt_r;
  logic      [       CTX_W-1:0]                    top;
  logic      [       CTX_W-1:0]                    top_r;
  logic      [       CTX_W-1:0]                    top_step_r;
  logic      [       CTX_W-1:0]                    top_cnt_r;
  logic      [     NUM_CTX-1:0][     SCALED_W-1:0] scaled_r;
  logic      [NUM_LEND_IDS-1:0][       STEP_W-1:0] step_r;
  logic      [     NUM_CTX-1:0]                    active_r;
  logic      [     NUM_CTX-1:0]                    active_cnt_r;
  logic      [     NUM_CTX-1:0][      SPARE_W-1:0] extra_r;
  logic      [     NUM_CTX-1:0][       LEND_W-1:0] share_calc;
  logic      [     NUM_CTX-1:0][       LEND_W-1:0] share_nxt;
  logic      [     NUM_CTX-1:0][       LEND_W-1:0] share_r;
  logic      [     NUM_CTX-1:0]                    starved_r;

  // issue
  logic                                            ar_free;
  logic      [     NUM_CTX-1:0]                    eligible;
  logic      [     NUM_CTX-1:0]                    rt_eligible;
  logic      [     NUM_CTX-1:0]                    be_eligible;
  logic                                            issue;
  logic      [       CTX_W-1:0]                    issue_ctx;
  logic      [    AXI_ID_W-1:0]                    issue_id;
  logic      [       CTX_W-1:0]                    rt_last_r;
  logic      [       CTX_W-1:0]                    be_last_r;

  // AR register
  logic                                            ar_valid_r;
  logic      [      ADDR_W-1:0]                    ar_addr_r;
  logic      [    AXI_ID_W-1:0]                    ar_id_r;
  logic      [             3:0]                    ar_len_r;
  logic      [      PROT_W-1:0]                    ar_prot_r;
  logic      [       SID_W-1:0]                    ar_user_r;

  // responses
  logic                                            r_valid;
  logic                                            r_ready;
  r_beat_t                                         r_in;
  r_beat_t                                         r_beat;
  track_t                                          rsp_head;
  logic                                            rsp_fire;
  logic                                            retire;
  logic      [       CTX_W-1:0]                    rsp_ctx;
  logic                                            beat_err;
  logic                                            err_valid_r;
  logic      [       CTX_W-1:0]                    err_ctx_r;
  axi_resp_e                                       err_resp_r;
  logic      [      ADDR_W-1:0]                    err_addr;
  logic      [     NUM_CTX-1:0]                    progress_r;

  // Copy the configuration into flops next to the issue logic. The ID
  // choice, buckets and caps see a register write one cycle late, and no
  // path runs from the register block through the issue decision.
  always_ff @(posedge i_clk) begin
    ctx_cfg_r   <= i_ctx_cfg;
    us_cycles_r <= i_glb.cycles_per_us;
  end

  // count cycles to one microsecond
  assign us_tick = (us_cnt_r + 1'b1 >= us_cycles_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_cnt_r <= '0;
    end else if (us_tick) begin
      us_cnt_r <= '0;
    end else begin
      us_cnt_r <= us_cnt_r + 1'b1;
    end
  end

  // take one client request per cycle, round robin over clients with room
  always_comb begin
    for (int k = 0; k < NUM_CLIENTS; k++) begin
      client_ok[k] = i_req_valid[k] && q_push_ready[i_req[k].ctx];
    end
    intake = 1'b0;
    intake_client = '0;
    for (int step = NUM_CLIENTS; step >= 1; step--) begin
      if (client_ok[(int'(client_last_r)+step)%NUM_CLIENTS]) begin
        intake = 1'b1;
        intake_client = CLIENT_W'(unsigned'((int'(client_last_r) + step) % NUM_CLIENTS));
      end
    end
    intake = intake && i_rst_n;
  end

  always_comb begin
    o_req_ready = '0;
    o_req_ready[intake_client] = intake;
  end

  assign intake_ctx = i_req[intake_client].ctx;
  assign intake_entry.addr = i_req[intake_client].addr;
  assign intake_entry.len = i_req[intake_client].len;
  assign intake_entry.client = intake_client;
  assign intake_entry.tag = i_req[intake_client].tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_last_r <= CLIENT_W'(unsigned'(NUM_CLIENTS - 1));
    end else if (intake) begin
      client_last_r <= intake_client;
    end
  end

  // A context's queue is a head of FRONT_DEPTH reads in flops and a region
  // of QUEUE_DEPTH reads in the shared queue RAM. A request goes straight
  // to the head only while its region is empty and no refill is in flight,
  // so the order within a context is kept. A request is refused only while
  // its own context's region is full.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      q_push_ready[c] = (ram_count_r[c] != QUEUE_CNT_W'(unsigned'(QUEUE_DEPTH)));
      direct[c] = intake && (intake_ctx == CTX_W'(unsigned'(c))) && (ram_count_r[c] == '0)
                  && !refill_pending_r[c] && (front_count[c] < FRONT_CNT_W'(unsigned'(FRONT_DEPTH)));
      ram_push[c] = intake && (intake_ctx == CTX_W'(unsigned'(c))) && !direct[c];
      front_push[c] = direct[c] || refill_pending_r[c];
      front_data[c] = refill_pending_r[c] ? ram_rdata : intake_entry;
      refill_want[c] = (ram_count_r[c] != '0)
                       && ((front_count[c] + FRONT_CNT_W'(refill_pending_r[c]))
                           < FRONT_CNT_W'(unsigned'(FRONT_DEPTH)));
      q_empty[c] = !q_valid[c] && (ram_count_r[c] == '0) && !refill_pending_r[c];
    end
  end

  // Refill one head per cycle, real-time contexts first, so a real-time
  // head never runs dry while its reads wait in RAM and best-effort reads
  // cannot pass it.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      refill_rt[c] = refill_want[c] && !ctx_cfg_r[c].be_class;
    end
  end

  assign refill = (refill_want != '0);
  assign refill_ctx = (refill_rt != '0) ? CTX_W'(rr_pick(
      refill_rt, refill_last_r
  )) : CTX_W'(rr_pick(
      refill_want, refill_last_r
  ));

  slr_ram_1r1w #(
      .DEPTH(NUM_CTX * QUEUE_DEPTH),
      .WIDTH($bits(ctx_req_t))
  ) u_queue_ram (
      .i_clk  (i_clk),
      .i_we   (ram_push != '0),
      .i_waddr({intake_ctx, ram_wptr_r[intake_ctx]}),
      .i_wdata(intake_entry),
      .i_re   (refill),
      .i_raddr({refill_ctx, ram_rptr_r[refill_ctx]}),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wptr_r       <= '0;
      ram_rptr_r       <= '0;
      ram_count_r      <= '0;
      refill_pending_r <= '0;
      refill_last_r    <= CTX_W'(unsigned'(NUM_CTX - 1));
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic pop;
        pop = refill && (refill_ctx == CTX_W'(unsigned'(c)));
        refill_pending_r[c] <= pop;
        if (ram_push[c]) begin
          ram_wptr_r[c] <= ram_wptr_r[c] + 1'b1;
        end
        if (pop) begin
          ram_rptr_r[c] <= ram_rptr_r[c] + 1'b1;
        end
        if (ram_push[c] && !pop) begin
          ram_count_r[c] <= ram_count_r[c] + 1'b1;
        end else if (pop && !ram_push[c]) begin
          ram_count_r[c] <= ram_count_r[c] - 1'b1;
        end
      end
      if (refill) begin
        refill_last_r <= refill_ctx;
      end
    end
  end

  // head reads of each context
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_front
    /* verilator lint_off PINCONNECTEMPTY */
    slr_fifo #(
        .DEPTH(FRONT_DEPTH),
        .WIDTH($bits(ctx_req_t))
    ) u_front (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(front_push[c]),
        .o_ready(),
        .i_data (front_data[c]),
        .o_valid(q_valid[c]),
        .i_ready(q_pop[c]),
        .o_data (q_head[c]),
        .o_count(front_count[c])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // regulator checks per context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      head_bytes[c] = READ_BYTES_W'({1'b0, q_head[c].len} + 5'd1) << BEAT_BYTES_LOG2;
      bucket_ok[c] = (ctx_cfg_r[c].rate == '0)
                     || ({{(TOKEN_W + 1 - READ_BYTES_W) {1'b0}}, head_bytes[c]}
                         <= {1'b0, tokens_r[c]});
      cap_ok[c] = (ctx_cfg_r[c].out_cap == 8'(OUT_CAP_NONE))
                  || (out_cnt_r[c] < OUT_CNT_W'(ctx_cfg_r[c].out_cap));
    end
  end

  // Real-time demand is the count of reads waiting and outstanding. The
  // shares below are computed from it over five registered stages, so the
  // share used in cycle t follows the demand of cycle t - 5.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      demand[c] = DEMAND_W'(out_cnt_r[c]) + DEMAND_W'(ram_count_r[c]) + DEMAND_W'(front_count[c])
                  + DEMAND_W'(refill_pending_r[c]);
      if (!i_ctx_cfg[c].open || i_ctx_cfg[c].be_class) begin
        demand[c] = '0;
      end
    end
  end

  // stage 1: register the demand
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_r <= '0;
    end else begin
      demand_r <= demand;
    end
  end

  // stage 2: total, spare IDs beyond one each, and the largest demand
  always_comb begin
    logic [OPEN_W-1:0] active_count;
    total = '0;
    active_count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      total = total + TOTAL_W'(demand_r[c]);
      active_count = active_count + OPEN_W'(demand_r[c] != '0);
    end
    spare = SPARE_W'(NUM_LEND_IDS - int'(active_count));
    if (int'(active_count) >= NUM_LEND_IDS) begin
      spare = '0;
    end
  end

  // Find the largest demand in a tree of pairs. The right one of a pair
  // wins only when larger, so a tie goes to the lower context.
  always_comb begin
    logic [NUM_CTX-1:0][DEMAND_W-1:0] most;
    logic [NUM_CTX-1:0][   CTX_W-1:0] who;
    for (int c = 0; c < NUM_CTX; c++) begin
      most[c] = demand_r[c];
      who[c]  = CTX_W'(unsigned'(c));
    end
    for (int width = NUM_CTX / 2; width >= 1; width = width / 2) begin
      for (int j = 0; j < width; j++) begin
        if (most[2*j+1] > most[2*j]) begin
          most[j] = most[2*j+1];
          who[j]  = who[2*j+1];
        end else begin
          most[j] = most[2*j];
          who[j]  = who[2*j];
        end
      end
    end
    top = who[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r      <= '0;
      spare_r      <= '0;
      top_r        <= '0;
      demand_cut_r <= '0;
    end else begin
      total_r      <= total;
      spare_r      <= spare;
      top_r        <= top;
      demand_cut_r <= demand_r;
    end
  end

  // stage 3: scale each demand by the spare IDs, and step through the total
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_r     <= '0;
      step_r       <= '0;
      active_r     <= '0;
      spare_step_r <= '0;
      top_step_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        scaled_r[c] <= SCALED_W'(demand_cut_r[c]) * SCALED_W'(spare_r);
        active_r[c] <= demand_cut_r[c] != '0;
      end
      for (int k = 1; k < NUM_LEND_IDS; k++) begin
        step_r[k] <= STEP_W'(total_r) * STEP_W'(unsigned'(k));
      end
      step_r[0]    <= '0;
      spare_step_r <= spare_r;
      top_step_r   <= top_r;
    end
  end

  // Stage 4 takes floor(spare * demand / total) as the number of steps
  // k * total at or below the scaled demand, which needs no divider.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_r      <= '0;
      active_cnt_r <= '0;
      spare_cnt_r  <= '0;
      top_cnt_r    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [SPARE_W-1:0] steps;
        steps = '0;
        for (int k = 1; k < NUM_LEND_IDS; k++) begin
          steps = steps + SPARE_W'(active_r[c] && (step_r[k] <= STEP_W'(scaled_r[c])));
        end
        extra_r[c] <= steps;
      end
      active_cnt_r <= active_r;
      spare_cnt_r  <= spare_step_r;
      top_cnt_r    <= top_step_r;
    end
  end

  // Stage 5 gives every active context one ID and its extra ones, and the
  // IDs that rounding down left over to the context of largest demand.
  always_comb begin
    logic [SPARE_W-1:0] extra_sum;
    logic [SPARE_W-1:0] left;
    extra_sum = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      extra_sum = extra_sum + extra_r[c];
    end
    left = spare_cnt_r - extra_sum;
    for (int c = 0; c < NUM_CTX; c++) begin
      share_calc[c] = '0;
      if (active_cnt_r[c]) begin
        share_calc[c] = LEND_W'(1) + LEND_W'(extra_r[c]);
        if (top_cnt_r == CTX_W'(unsigned'(c))) begin
          share_calc[c] = share_calc[c] + LEND_W'(left);
        end
      end
    end
  end

  // A real-time context is starved while it has a read waiting, its
  // reserved ID is busy and it holds no lendable ID.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        starved_r[c] <= !q_empty[c] && i_ctx_cfg[c].open && !i_ctx_cfg[c].be_class
                        && (lend_held_r[c] == '0) && (id_cnt_r[c] != '0);
      end
    end
  end

  // While a context is starved no other share rises. Shares that only fall
  // drain the other contexts, so the starved one finds an idle ID.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      share_nxt[c] = share_calc[c];
      if ((starved_r != '0) && !starved_r[c] && (share_r[c] < share_calc[c])) begin
        share_nxt[c] = share_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= '0;
    end else begin
      share_r <= share_nxt;
    end
  end

  // Count the lendable IDs each context holds as the IDs are taken and
  // given back, to keep an adder tree out of the ID choice.
  always_comb begin
    lend_take = issue && (int'(issue_id) >= FIRST_LEND_ID) && (id_cnt_r[issue_id] == '0);
    lend_give = retire && (int'(r_beat.id) >= FIRST_LEND_ID) && (id_cnt_r[r_beat.id] == LIST_CNT_W'(1))
        && !(issue && (issue_id == r_beat.id));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lend_held_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        lend_held_r[c] <= lend_held_r[c]
            + LEND_W'(lend_take && (issue_ctx == CTX_W'(unsigned'(c))))
            - LEND_W'(lend_give && (rsp_ctx == CTX_W'(unsigned'(c))));
      end
    end
  end

  // Mark the lowest-numbered lendable IDs of each context, as many as the
  // share of the next cycle. A context over its share keeps sending on these
  // and lets its other lendable IDs drain. The mark is a cycle old when used,
  // so it can only name fewer IDs than the context then holds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lend_keep_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [LEND_W-1:0] kept;
        logic              held;
        kept = '0;
        for (int j = 0; j < NUM_LEND_IDS; j++) begin
          held = (id_cnt_r[FIRST_LEND_ID+j] != '0)
                 && (id_ctx_r[FIRST_LEND_ID+j] == CTX_W'(unsigned'(c)));
          lend_keep_r[c][j] <= held && (kept < share_nxt[c]);
          kept = kept + LEND_W'(held);
        end
      end
    end
  end

  // Each context gets its ID candidate in parallel. A real-time context
  // takes the least loaded of its reserved ID and the lendable IDs that are
  // idle or already its own, within its share. Ties go to the lower ID.
  always_comb begin
    logic [NUM_IDS-1:0]                 cand;
    logic [NUM_IDS-1:0][LIST_CNT_W-1:0] cnt;
    logic [NUM_IDS-1:0][  AXI_ID_W-1:0] idx;
    logic [NUM_IDS-1:0]                 ok;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        cand[i] = 1'b0;
        if (i == c) begin
          cand[i] = 1'b1;
        end else if (i >= FIRST_LEND_ID && !ctx_cfg_r[c].be_class) begin
          if (id_cnt_r[i] == '0) begin
            cand[i] = lend_held_r[c] < share_r[c];
          end else begin
            cand[i] = (id_ctx_r[i] == CTX_W'(unsigned'(c)))
                      && ((lend_held_r[c] <= share_r[c]) || lend_keep_r[c][i-FIRST_LEND_ID]);
          end
        end
        ok[i]  = cand[i] && (id_cnt_r[i] < LIST_CNT_W'(unsigned'(ID_LIST_DEPTH)));
        cnt[i] = id_cnt_r[i];
        idx[i] = AXI_ID_W'(unsigned'(i));
      end

      // reduce pairwise, four levels for sixteen IDs
      for (int width = NUM_IDS / 2; width >= 1; width = width / 2) begin
        for (int j = 0; j < width; j++) begin
          if (!ok[2*j] || (ok[2*j+1] && cnt[2*j+1] < cnt[2*j])) begin
            ok[j]  = ok[2*j+1];
            cnt[j] = cnt[2*j+1];
            idx[j] = idx[2*j+1];
          end else begin
            ok[j]  = ok[2*j];
            cnt[j] = cnt[2*j];
            idx[j] = idx[2*j];
          end
        end
      end
      id_ok[c]   = ok[0];
      best_id[c] = idx[0];
    end
  end

  // pick one context, real-time first
  assign ar_free  = !ar_valid_r || i_arready;
  assign eligible = q_valid & bucket_ok & cap_ok & id_ok;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rt_eligible[c] = eligible[c] && !ctx_cfg_r[c].be_class;
      be_eligible[c] = eligible[c] && ctx_cfg_r[c].be_class;
    end
  end

  assign issue = ar_free && (eligible != '0) && i_rst_n;
  assign issue_ctx = (rt_eligible != '0) ? CTX_W'(rr_pick(
      rt_eligible, rt_last_r
  )) : CTX_W'(rr_pick(
      be_eligible, be_last_r
  ));
  assign issue_id = best_id[issue_ctx];

  always_comb begin
    q_pop = '0;
    q_pop[issue_ctx] = issue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_last_r <= CTX_W'(unsigned'(NUM_CTX - 1));
      be_last_r <= CTX_W'(unsigned'(NUM_CTX - 1));
    end else if (issue) begin
      if (rt_eligible != '0) begin
        rt_last_r <= issue_ctx;
      end else begin
        be_last_r <= issue_ctx;
      end
    end
  end

  // AR register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_free) begin
      ar_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ar_addr_r <= q_head[issue_ctx].addr;
      ar_id_r   <= issue_id;
      ar_len_r  <= q_head[issue_ctx].len;
      ar_prot_r <= ctx_cfg_r[issue_ctx].prot;
      ar_user_r <= ctx_cfg_r[issue_ctx].sid;
    end
  end

  assign o_arvalid = ar_valid_r && i_rst_n;
  assign o_araddr = ar_addr_r;
  assign o_arid = ar_id_r;
  assign o_arlen = {4'b0, ar_len_r};
  assign o_arsize = 3'd5;
  assign o_arburst = 2'b01;
  assign o_arprot = ar_prot_r;
  assign o_arcache = 4'b0011;
  assign o_aruser = ar_user_r;

  // Register the R channel so that ID lookup, client steering and the
  // client's ready start from flops rather than from the bus.
  assign r_in.id = i_rid;
  assign r_in.data = i_rdata;
  assign r_in.resp = i_rresp;
  assign r_in.last = i_rlast;

  slr_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rvalid),
      .o_ready(o_rready),
      .i_data (r_in),
      .o_valid(r_valid),
      .i_ready(r_ready),
      .o_data (r_beat)
  );

  // route each beat by the head of its ID list
  assign rsp_head = track_r[r_beat.id][id_rptr_r[r_beat.id]];
  assign rsp_ctx  = id_ctx_r[r_beat.id];
  assign r_ready  = i_rst_n && i_rsp_ready[rsp_head.client];
  assign rsp_fire = r_valid && r_ready;
  assign retire   = rsp_fire && r_beat.last;
  assign beat_err = rsp_fire && r_beat.resp[1] && !err_seen_r[r_beat.id];

  always_comb begin
    o_rsp_valid = '0;
    o_rsp_valid[rsp_head.client] = r_valid && i_rst_n;
  end

  assign o_rsp.data = r_beat.data;
  assign o_rsp.tag  = rsp_head.tag;
  assign o_rsp.ctx  = rsp_ctx;
  assign o_rsp.resp = axi_resp_e'(r_beat.resp);
  assign o_rsp.last = r_beat.last;

  // ID lists
  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      id_cnt_nxt[i] = id_cnt_r[i];
      if (issue && issue_id == AXI_ID_W'(unsigned'(i))) begin
        id_cnt_nxt[i] = id_cnt_nxt[i] + 1'b1;
      end
      if (retire && r_beat.id == AXI_ID_W'(unsigned'(i))) begin
        id_cnt_nxt[i] = id_cnt_nxt[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_cnt_r   <= '0;
      id_ctx_r   <= '0;
      id_wptr_r  <= '0;
      id_rptr_r  <= '0;
      err_seen_r <= '0;
    end else begin
      id_cnt_r <= id_cnt_nxt;
      if (issue) begin
        id_ctx_r[issue_id]  <= issue_ctx;
        id_wptr_r[issue_id] <= id_wptr_r[issue_id] + 1'b1;
      end
      if (retire) begin
        id_rptr_r[r_beat.id] <= id_rptr_r[r_beat.id] + 1'b1;
      end
      if (rsp_fire) begin
        if (r_beat.last) begin
          err_seen_r[r_beat.id] <= 1'b0;
        end else if (r_beat.resp[1]) begin
          err_seen_r[r_beat.id] <= 1'b1;
        end
      end
    end
  end

  // Write the routing entry one cycle after the issue to keep the ID
  // choice off the decode of 512 entries. The first beat of that read
  // reaches the lookup three cycles after the issue at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_we_r <= 1'b0;
    end else begin
      track_we_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      track_id_r <= issue_id;
      track_ptr_r <= id_wptr_r[issue_id];
      track_entry_r.client <= q_head[issue_ctx].client;
      track_entry_r.tag <= q_head[issue_ctx].tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_we_r) begin
      track_r[track_id_r][track_ptr_r] <= track_entry_r;
    end
  end

  // The start address is only needed for an error report, so it sits in
  // a RAM read in the cycle of the beat and reported one cycle later.
  slr_ram_1r1w #(
      .DEPTH(NUM_IDS * ID_LIST_DEPTH),
      .WIDTH(ADDR_W)
  ) u_addr_ram (
      .i_clk  (i_clk),
      .i_we   (issue),
      .i_waddr({issue_id, id_wptr_r[issue_id]}),
      .i_wdata(q_head[issue_ctx].addr),
      .i_re   (beat_err),
      .i_raddr({r_beat.id, id_rptr_r[r_beat.id]}),
      .o_rdata(err_addr)
  );

  // error report and progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      progress_r  <= '0;
    end else begin
      err_valid_r <= beat_err;
      progress_r  <= '0;
      if (retire) begin
        progress_r[rsp_ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_err) begin
      err_ctx_r  <= rsp_ctx;
      err_resp_r <= axi_resp_e'(r_beat.resp);
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err.ctx = err_ctx_r;
  assign o_err.resp = err_resp_r;
  assign o_err.addr = err_addr;
  assign o_ctx_progress = progress_r;

  // Update the token buckets and outstanding counts for both outcomes of
  // the issue decision, and let the decision only pick one at the end.
  always_comb begin
    logic [TOKEN_W:0] refill_by;
    logic [TOKEN_W:0] kept;
    logic [TOKEN_W:0] spent;
    logic [OUT_CNT_W-1:0] out_kept;
    logic issued;
    for (int c = 0; c < NUM_CTX; c++) begin
      issued = issue && (issue_ctx == CTX_W'(unsigned'(c)));

      refill_by = (us_tick && ctx_cfg_r[c].rate != '0) ? {1'b0, ctx_cfg_r[c].rate} : '0;
      kept = {1'b0, tokens_r[c]} + refill_by;
      spent = kept;
      if (ctx_cfg_r[c].rate != '0) begin
        spent = kept - (TOKEN_W + 1)'(head_bytes[c]);
      end
      if (kept > {1'b0, ctx_cfg_r[c].depth}) begin
        kept = {1'b0, ctx_cfg_r[c].depth};
      end
      if (spent > {1'b0, ctx_cfg_r[c].depth}) begin
        spent = {1'b0, ctx_cfg_r[c].depth};
      end
      tokens_nxt[c] = issued ? spent[TOKEN_W-1:0] : kept[TOKEN_W-1:0];

      out_kept = out_cnt_r[c];
      if (retire && rsp_ctx == CTX_W'(unsigned'(c))) begin
        out_kept = out_kept - 1'b1;
      end
      out_cnt_nxt[c] = issued ? out_kept + 1'b1 : out_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r  <= '0;
      out_cnt_r <= '0;
    end else begin
      tokens_r  <= tokens_nxt;
      out_cnt_r <= out_cnt_nxt;
    end
  end

  // A line fill of two single-beat reads could go out at once.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_rd_ok[c] = q_empty[c]
                       && ((ctx_cfg_r[c].rate == '0)
                           || (tokens_r[c] >= TOKEN_W'(unsigned'(FILL_BYTES))))
                       && ((ctx_cfg_r[c].out_cap == 8'(OUT_CAP_NONE))
                           || ({1'b0, out_cnt_r[c]} + (OUT_CNT_W + 1)'(unsigned'(FILL_READS))
                               <= (OUT_CNT_W + 1)'(ctx_cfg_r[c].out_cap)));
      o_ctx_busy[c] = (out_cnt_r[c] != '0) || !q_empty[c];
    end
  end

  assign o_idle = (out_cnt_r == '0) && (q_empty == '1) && !ar_valid_r;

  // contexts whose head read waits on their own bucket, cap or ID lists
  // A real-time context at its ID share is held by its own reads, as at its
  // cap, so it keeps off the cache's MSHR reserve in the same way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limited_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        limited_r[c] <= q_valid[c]
            && (!bucket_ok[c] || !cap_ok[c] || (!id_ok[c] && !ctx_cfg_r[c].be_class));
      end
    end
  end

  // contexts whose head read waits on their own bucket or cap only, and on
  // their bucket
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      bucket_held_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        held_r[c]        <= q_valid[c] && (!bucket_ok[c] || !cap_ok[c]);
        bucket_held_r[c] <= q_valid[c] && !bucket_ok[c];
      end
    end
  end

  assign o_ctx_limited = limited_r;
  assign o_ctx_held = held_r;
  assign o_ctx_bucket_held = bucket_held_r;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
      {o_araddr, o_arid, o_arlen, o_arprot, o_aruser}
  )));
  a_issue_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ((ctx_cfg_r[issue_ctx].out_cap == 8'(OUT_CAP_NONE))
               || (out_cnt_r[issue_ctx] < OUT_CNT_W'(ctx_cfg_r[issue_ctx].out_cap))));
  a_out_cnt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (out_cnt_r[issue_ctx] != '1));
  a_issue_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> bucket_ok[issue_ctx]);
  a_id_one_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ((id_cnt_r[issue_id] == '0) || (id_ctx_r[issue_id] == issue_ctx)));
  a_lend_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lend_take |-> (lend_held_r[issue_ctx] < share_r[issue_ctx]));

  // count the lendable IDs each context holds, from the ID lists
  logic [NUM_CTX-1:0][LEND_W-1:0] lend_held;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      lend_held[c] = '0;
      for (int i = FIRST_LEND_ID; i < NUM_IDS; i++) begin
        lend_held[c] = lend_held[c]
            + LEND_W'((id_cnt_r[i] != '0) && (id_ctx_r[i] == CTX_W'(unsigned'(c))));
      end
    end
  end

  a_lend_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lend_held_r == lend_held);

  // count the IDs a context over its share may still send on
  logic [NUM_CTX-1:0][LEND_W:0] keep_count;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      keep_count[c] = '0;
      for (int j = 0; j < NUM_LEND_IDS; j++) begin
        keep_count[c] = keep_count[c] + (LEND_W + 1)'(lend_keep_r[c][j]
            && (id_cnt_r[FIRST_LEND_ID+j] != '0)
            && (id_ctx_r[FIRST_LEND_ID+j] == CTX_W'(unsigned'(c))));
      end
    end
  end

  a_keep_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && (lend_held_r[issue_ctx] > share_r[issue_ctx]))
    |-> (keep_count[issue_ctx] <= (LEND_W + 1)'(share_r[issue_ctx])));
  a_over_share_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && (int'(issue_id) >= FIRST_LEND_ID) && (lend_held_r[issue_ctx] > share_r[issue_ctx]))
    |-> lend_keep_r[issue_ctx][int'(issue_id)-FIRST_LEND_ID]);
  // add up the shares
  logic [LEND_W+CTX_W-1:0] share_sum;
  logic [LEND_W+CTX_W-1:0] calc_sum;
  logic                    calc_min_ok;

  always_comb begin
    share_sum = '0;
    calc_sum = '0;
    calc_min_ok = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      share_sum = share_sum + (LEND_W + CTX_W)'(share_r[c]);
      calc_sum = calc_sum + (LEND_W + CTX_W)'(share_calc[c]);
      calc_min_ok = calc_min_ok && ((share_calc[c] != '0) == active_cnt_r[c]);
    end
  end

  a_share_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    share_sum <= (LEND_W + CTX_W)'(unsigned'(NUM_LEND_IDS)));
  a_share_calc_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active_cnt_r != '0) |-> (calc_sum == (LEND_W + CTX_W)'(unsigned'(NUM_LEND_IDS))));
  a_share_calc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) calc_min_ok);
  a_be_own_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && ctx_cfg_r[issue_ctx].be_class) |-> (issue_id == AXI_ID_W'(issue_ctx)));
  a_lend_rt_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ((issue_id == AXI_ID_W'(issue_ctx))
               || (int'(issue_id) >= FIRST_LEND_ID && !ctx_cfg_r[issue_ctx].be_class)));
  a_id_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (id_cnt_r[issue_id] < LIST_CNT_W'(unsigned'(ID_LIST_DEPTH))));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> (id_cnt_r[r_beat.id] != '0));
  a_track_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid |-> !(track_we_r && (track_id_r == r_beat.id) && (track_ptr_r == id_rptr_r[r_beat.id])));
  a_rsp_onehot :
  assert property (@(posedge i_clk) $onehot0(o_rsp_valid));
  a_req_onehot :
  assert property (@(posedge i_clk) $onehot0(o_req_ready));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> (!o_arvalid && !o_rready && (o_req_ready == '0) && (o_rsp_valid == '0)));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_queue_checks
    a_front_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_push[c] |-> (front_count[c] < FRONT_CNT_W'(unsigned'(FRONT_DEPTH))));
    a_region_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_push[c] |-> (ram_count_r[c] < QUEUE_CNT_W'(unsigned'(QUEUE_DEPTH))));
    a_direct_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct[c] && refill_pending_r[c]));
  end
`endif

endmodule
