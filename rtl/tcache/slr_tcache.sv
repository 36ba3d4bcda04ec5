// Texel cache

module slr_tcache
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  glb_cfg_t                i_glb,
    input  bind_set_t               i_bind,
    input  ctx_cfg_t  [NUM_CTX-1:0] i_ctx_cfg,
    input  logic                    i_in_valid,
    output logic                    o_in_ready,
    input  pdiv_out_t               i_in,
    output logic                    o_out_valid,
    input  logic                    i_out_ready,
    output tex_out_t                o_out,
    output logic                    o_rd_req_valid,
    input  logic                    i_rd_req_ready,
    output rd_req_t                 o_rd_req,
    input  logic                    i_rd_rsp_valid,
    output logic                    o_rd_rsp_ready,
    input  rd_rsp_t                 i_rd_rsp,
    input  logic      [NUM_CTX-1:0] i_ctx_rd_ok,
    input  logic      [NUM_CTX-1:0] i_ctx_halted,
    input  logic      [NUM_CTX-1:0] i_ctx_clear,
    output logic      [NUM_CTX-1:0] o_ctx_busy
);

  // input skid to footprint
  logic                                                     skid_valid;
  logic                                                     skid_ready;
  pdiv_out_t                                                skid_data;

  // footprint to pass
  logic                                                     foot_valid;
  logic                                                     foot_ready;
  slot_t                                                    foot_slot;
  tap_info_t   [NUM_SAMPLES-1:0]                            foot_info;
  tap_t        [ NUM_TEXELS-1:0]                            foot_tap;
  slot_ctx_t                                                foot_ctx;
  logic        [    NUM_CTX-1:0]                            ctx_stop;
  logic        [    NUM_CTX-1:0]                            ctx_clearing;

  // pass to tags
  logic                                                     pass_valid;
  logic                                                     pass_ready;
  qentry_t                                                  pass;
  bank_req_t   [   TC_BANKS-1:0]                            pass_req;
  lookup_t                                                  lookup;
  logic                                                     lookup_valid;
  logic                                                     lookup_ready;

  // tags to queues and MSHRs
  logic        [ NUM_QUEUES-1:0]                            queue_room;
  logic                                                     push;
  logic        [    QUEUE_W-1:0]                            push_queue;
  qentry_t                                                  push_entry;
  logic        [   TC_BANKS-1:0]                            mshr_free;
  logic        [    NUM_CTX-1:0][      MSHR_W:0]            mshr_count;
  logic        [       MSHR_W:0]                            mshr_be_count;
  logic        [   TC_BANKS-1:0]                            alloc;
  mshr_alloc_t [   TC_BANKS-1:0]                            alloc_info;
  logic                                                     done_valid;
  logic        [     BANK_W-1:0]                            done_bank;
  logic        [     LINE_W-1:0]                            done_line;
  logic                                                     fill_valid;
  fill_wr_t                                                 fill;
  logic        [    NUM_CTX-1:0]                            mshr_busy;
  line_state_e [   TC_BANKS-1:0][BANK_LINES-1:0]            line_state;

  // queues to output
  logic        [ NUM_QUEUES-1:0]                            head_valid;
  qentry_t     [ NUM_QUEUES-1:0]                            head;
  logic        [ NUM_QUEUES-1:0]                            pop;
  logic        [   TC_BANKS-1:0]                            unpin;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            unpin_line;
  logic        [   TC_BANKS-1:0]                            bank_re;
  logic        [   TC_BANKS-1:0][    LINE_W-1:0]            bank_raddr;
  logic        [   TC_BANKS-1:0][           1:0][ROW_W-1:0] bank_rdata;

  // halt after a read error, until the context reset clears the context
  logic        [    NUM_CTX-1:0]                            err_halt_r;
  logic        [    NUM_CTX-1:0]                            err_now;
  logic        [    NUM_CTX-1:0]                            halted;

  // slots inside the unit per context
  logic        [    NUM_CTX-1:0][SLOT_CNT_W-1:0]            slots_r;

  // Register the input so that lookup stalls never reach the input ready.
  slr_skid #(
      .WIDTH($bits(pdiv_out_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_in_valid),
      .o_ready(o_in_ready),
      .i_data (i_in),
      .o_valid(skid_valid),
      .i_ready(skid_ready),
      .o_data (skid_data)
  );

  slr_tcache_foot u_foot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_glb     (i_glb),
      .i_bind    (i_bind),
      .i_ctx_stop(ctx_stop),
      .i_valid   (skid_valid),
      .o_ready   (skid_ready),
      .i_in      (skid_data),
      .o_valid   (foot_valid),
      .i_ready   (foot_ready),
      .o_slot    (foot_slot),
      .o_info    (foot_info),
      .o_tap     (foot_tap),
      .o_ctx     (foot_ctx)
  );

  slr_tcache_pass u_pass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(foot_valid),
      .o_ready(foot_ready),
      .i_slot (foot_slot),
      .i_info (foot_info),
      .i_tap  (foot_tap),
      .i_ctx  (foot_ctx),
      .o_valid(pass_valid),
      .i_ready(pass_ready),
      .o_pass (pass),
      .o_req  (pass_req)
  );

  // The skid holds the next pass and its tag address in flops, so the tag
  // stage's finish decision does not reach the line selection and footprint.
  slr_skid #(
      .WIDTH($bits(lookup_t))
  ) u_pass_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_valid),
      .o_ready(pass_ready),
      .i_data ({pass, pass_req}),
      .o_valid(lookup_valid),
      .i_ready(lookup_ready),
      .o_data (lookup)
  );

  slr_tcache_tags u_tags (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb          (i_glb),
      .i_ctx_cfg      (i_ctx_cfg),
      .i_ctx_rd_ok    (i_ctx_rd_ok),
      .i_ctx_halted   (halted),
      .i_ctx_clear    (i_ctx_clear),
      .o_ctx_stop     (ctx_stop),
      .o_ctx_clearing (ctx_clearing),
      .i_valid        (lookup_valid),
      .o_ready        (lookup_ready),
      .i_pass         (lookup.pass),
      .i_req          (lookup.req),
      .i_queue_room   (queue_room),
      .o_push         (push),
      .o_push_queue   (push_queue),
      .o_push_entry   (push_entry),
      .i_mshr_free    (mshr_free),
      .i_mshr_count   (mshr_count),
      .i_mshr_be_count(mshr_be_count),
      .o_alloc        (alloc),
      .o_alloc_info   (alloc_info),
      .i_done_valid   (done_valid),
      .i_done_bank    (done_bank),
      .i_done_line    (done_line),
      .i_unpin        (unpin),
      .i_unpin_line   (unpin_line),
      .o_line_state   (line_state)
  );

  slr_tcache_mshr u_mshr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bind        (i_bind),
      .i_ctx_halted  (halted),
      .o_free        (mshr_free),
      .i_alloc       (alloc),
      .i_alloc_info  (alloc_info),
      .o_count       (mshr_count),
      .o_be_count    (mshr_be_count),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .i_rd_rsp      (i_rd_rsp),
      .o_fill_valid  (fill_valid),
      .o_fill        (fill),
      .o_done_valid  (done_valid),
      .o_done_bank   (done_bank),
      .o_done_line   (done_line),
      .o_ctx_busy    (mshr_busy)
  );

  // queue passes per eye and for best effort
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    slr_tcache_queue #(
        .DEPTH((q == QUEUE_BE) ? BE_QUEUE_DEPTH : RT_QUEUE_DEPTH),
        .WIDTH(QENTRY_W)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push && (push_queue == q[QUEUE_W-1:0])),
        .i_data (push_entry),
        .o_room (queue_room[q]),
        .o_valid(head_valid[q]),
        .i_pop  (pop[q]),
        .o_data (head[q])
    );
  end

  slr_tcache_data u_data (
      .i_clk       (i_clk),
      .i_fill_valid(fill_valid),
      .i_fill      (fill),
      .i_re        (bank_re),
      .i_raddr     (bank_raddr),
      .o_rdata     (bank_rdata)
  );

  slr_tcache_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_halted   (halted),
      .i_push         (push),
      .i_push_queue   (push_queue),
      .i_push_quad_end(push_entry.last && push_entry.slot.last),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .o_pop          (pop),
      .i_line_state   (line_state),
      .o_unpin        (unpin),
      .o_unpin_line   (unpin_line),
      .o_re           (bank_re),
      .o_raddr        (bank_raddr),
      .i_rdata        (bank_rdata),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (i_out_ready),
      .o_out          (o_out)
  );

  // An error response halts its context in the same cycle, ahead of the
  // fault unit, so the failed line never looks pending to a new lookup.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      err_now[c] = i_rd_rsp_valid && o_rd_rsp_ready && i_rd_rsp.resp[1]
          && (i_rd_rsp.ctx == c[CTX_W-1:0]);
    end
  end

  assign halted = i_ctx_halted | err_halt_r | err_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_halt_r <= '0;
    end else begin
      err_halt_r <= (err_halt_r | err_now) & ~i_ctx_clear;
    end
  end

  // count slots inside per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        slots_r[c] <= slots_r[c]
            + SLOT_CNT_W'(i_in_valid && o_in_ready && (i_in.slot.ctx == c[CTX_W-1:0]))
            - SLOT_CNT_W'(o_out_valid && i_out_ready && (o_out.slot.ctx == c[CTX_W-1:0]));
      end
    end
  end

  // hold a context busy while it has slots, MSHRs, unsent reads or an invalidation
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_busy[c] = (slots_r[c] != '0) || mshr_busy[c] || ctx_clearing[c];
    end
  end

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_in_valid && !o_in_ready) |=> i_in_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_rd_req_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> ((o_rd_req.len == '0) && (o_rd_req.addr[4:0] == '0)));
`endif

endmodule
