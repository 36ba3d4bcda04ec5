// Top-level testbench harness shared by the test modules

  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_ref_types_pkg::*;
  import slr_tb_pkg::*;
  import slr_tb_env_pkg::*;

  // The specification makes the engine bit-exact to its arithmetic, so frames
  // are compared with the model at zero tolerance.
  localparam int TOL = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 2_000_000;
  string test_name = "";
  bit sink_configured = 1'b0;
  int frames_before_reset[2] = '{0, 0};
  int underruns_before_reset[2] = '{0, 0};
  int first_frame[2] = '{-1, -1};
  int unsigned port_errors = 0;
  bit strict_reset_ports = 1'b0;
  int reset_edges = 0;
  slr_tb_env env;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    env.cycle = cycle + 1;
    if (cycle == watchdog_cycles) begin
      $display("ERROR watchdog: no end of test after %0d cycles", watchdog_cycles);
      $display("  frames %0d and %0d, reads %0d with %0d outstanding, writes %0d, APB %0d of %0d done",
               sink0.frames_done, sink1.frames_done, env.reads_seen, mem.outstanding_reads(),
               env.writes_seen, apb.queue.completed, apb.queue.issued);
      $display("TEST FAILED %s (watchdog)", test_name);
      $fatal(1, "watchdog");
    end
  end

  // DUT ports
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [15:0]                   paddr;
  logic [31:0]                   pwdata;
  logic [3:0]                    pstrb;
  logic [2:0]                    pprot;
  logic [31:0]                   prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          arvalid;
  logic                          arready;
  logic [ADDR_W-1:0]             araddr;
  logic [AXI_ID_W-1:0]           arid;
  logic [7:0]                    arlen;
  logic [2:0]                    arsize;
  logic [1:0]                    arburst;
  logic [2:0]                    arprot;
  logic [3:0]                    arcache;
  logic [SID_W-1:0]              aruser;
  logic                          rvalid;
  logic                          rready;
  logic [AXI_DATA_W-1:0]         rdata;
  logic [AXI_ID_W-1:0]           rid;
  logic [1:0]                    rresp;
  logic                          rlast;
  logic                          awvalid;
  logic                          awready;
  logic [ADDR_W-1:0]             awaddr;
  logic [AXI_ID_W-1:0]           awid;
  logic [7:0]                    awlen;
  logic [2:0]                    awsize;
  logic [1:0]                    awburst;
  logic [2:0]                    awprot;
  logic [3:0]                    awcache;
  logic [SID_W-1:0]              awuser;
  logic                          wvalid;
  logic                          wready;
  logic [AXI_DATA_W-1:0]         wdata;
  logic [AXI_STRB_W-1:0]         wstrb;
  logic                          wlast;
  logic                          bvalid;
  logic                          bready;
  logic [AXI_ID_W-1:0]           bid;
  logic [1:0]                    bresp;
  logic [NUM_EYES-1:0]           disp_tvalid;
  logic [NUM_EYES-1:0]           disp_tready;
  logic [NUM_EYES-1:0][63:0]     disp_tdata;
  logic [NUM_EYES-1:0]           disp_tuser;
  logic [NUM_EYES-1:0]           disp_tlast;
  logic [NUM_CTX-1:0]            ctx_irq;
  logic                          irq;

  `include "slr_tb_tasks.svh"

  slr_top u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (pprot),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_arvalid      (arvalid),
    .i_arready      (arready),
    .o_araddr       (araddr),
    .o_arid         (arid),
    .o_arlen        (arlen),
    .o_arsize       (arsize),
    .o_arburst      (arburst),
    .o_arprot       (arprot),
    .o_arcache      (arcache),
    .o_aruser       (aruser),
    .i_rvalid       (rvalid),
    .o_rready       (rready),
    .i_rdata        (rdata),
    .i_rid          (rid),
    .i_rresp        (rresp),
    .i_rlast        (rlast),
    .o_awvalid      (awvalid),
    .i_awready      (awready),
    .o_awaddr       (awaddr),
    .o_awid         (awid),
    .o_awlen        (awlen),
    .o_awsize       (awsize),
    .o_awburst      (awburst),
    .o_awprot       (awprot),
    .o_awcache      (awcache),
    .o_awuser       (awuser),
    .o_wvalid       (wvalid),
    .i_wready       (wready),
    .o_wdata        (wdata),
    .o_wstrb        (wstrb),
    .o_wlast        (wlast),
    .i_bvalid       (bvalid),
    .o_bready       (bready),
    .i_bid          (bid),
    .i_bresp        (bresp),
    .o_disp_tvalid  (disp_tvalid),
    .i_disp_tready  (disp_tready),
    .o_disp_tdata   (disp_tdata),
    .o_disp_tuser   (disp_tuser),
    .o_disp_tlast   (disp_tlast),
    .o_ctx_irq      (ctx_irq),
    .o_irq          (irq)
  );

  slr_apb_master apb (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .o_psel     (psel),
    .o_penable  (penable),
    .o_pwrite   (pwrite),
    .o_paddr    (paddr),
    .o_pwdata   (pwdata),
    .o_pstrb    (pstrb),
    .o_pprot    (pprot),
    .i_prdata   (prdata),
    .i_pready   (pready),
    .i_pslverr  (pslverr)
  );

  slr_axi_mem mem (
    .i_clk      (clk),
    .i_rst_n    (mem_rst_n),
    .i_arvalid  (arvalid),
    .o_arready  (arready),
    .i_araddr   (araddr),
    .i_arid     (arid),
    .i_arlen    (arlen),
    .i_arsize   (arsize),
    .i_arburst  (arburst),
    .i_arprot   (arprot),
    .i_arcache  (arcache),
    .i_aruser   (aruser),
    .o_rvalid   (rvalid),
    .i_rready   (rready),
    .o_rdata    (rdata),
    .o_rid      (rid),
    .o_rresp    (rresp),
    .o_rlast    (rlast),
    .i_awvalid  (awvalid),
    .o_awready  (awready),
    .i_awaddr   (awaddr),
    .i_awid     (awid),
    .i_awlen    (awlen),
    .i_awsize   (awsize),
    .i_awburst  (awburst),
    .i_awprot   (awprot),
    .i_awcache  (awcache),
    .i_awuser   (awuser),
    .i_wvalid   (wvalid),
    .o_wready   (wready),
    .i_wdata    (wdata),
    .i_wstrb    (wstrb),
    .i_wlast    (wlast),
    .o_bvalid   (bvalid),
    .i_bready   (bready),
    .o_bid      (bid),
    .o_bresp    (bresp)
  );

  slr_disp_sink #(
    .INDEX  (0)
  ) sink0 (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_tvalid        (disp_tvalid[0]),
    .o_tready        (disp_tready[0]),
    .i_tdata         (disp_tdata[0]),
    .i_tuser         (disp_tuser[0]),
    .i_tlast         (disp_tlast[0]),
    .i_follow        (1'b0),
    .i_follow_ready  (1'b0)
  );

  // In side-by-side layout output 1 takes the ready of output 0.
  bit sbs_follow_on = 1'b0;
  slr_disp_sink #(
    .INDEX  (1)
  ) sink1 (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_tvalid        (disp_tvalid[1]),
    .o_tready        (disp_tready[1]),
    .i_tdata         (disp_tdata[1]),
    .i_tuser         (disp_tuser[1]),
    .i_tlast         (disp_tlast[1]),
    .i_follow        (env.layout_sbs || sbs_follow_on),
    .i_follow_ready  (disp_tready[0])
  );

  // ---------------------------------------------------------------------------
  // monitors

  // With +WB_DIAG, print every 20000 cycles what held each writeback
  // context: its credits, staging entries, turn, write cap and reads.
  localparam int WB_DIAG_SPAN = 20_000;
  bit wb_diag_on = 1'b0;
  int wb_diag_age = 0;
  int wbd_credit[8];
  int wbd_stage[8];
  int wbd_turn[8];
  int wbd_groups[8];
  int wbd_retires[8];
  int wbd_cap_full[8];
  int wbd_staged_wait[8];
  int wbd_loads[8];
  int wbd_rd_cap[8];
  int wbd_passes[8];
  int wbd_queue_full = 0;
  int wbd_loader_busy = 0;
  int wbd_walker_idle = 0;

  initial begin
    wb_diag_on = $test$plusargs("WB_DIAG");
    wbd_clear();
  end

  function automatic void wbd_clear();
    for (int c = 0; c < 8; c++) begin
      wbd_credit[c] = 0;
      wbd_stage[c] = 0;
      wbd_turn[c] = 0;
      wbd_groups[c] = 0;
      wbd_retires[c] = 0;
      wbd_cap_full[c] = 0;
      wbd_staged_wait[c] = 0;
      wbd_loads[c] = 0;
      wbd_rd_cap[c] = 0;
      wbd_passes[c] = 0;
    end
    wbd_queue_full = 0;
    wbd_loader_busy = 0;
    wbd_walker_idle = 0;
  endfunction

  always @(posedge clk) begin
    if (wb_diag_on && rst_n) begin
      for (int c = 0; c < 8; c++) begin
        if (u_dut.u_sched.u_drr.o_runnable[c]) begin
          if (!u_dut.u_sched.u_drr.credit_ok[c]) wbd_credit[c]++;
          if (!u_dut.u_sched.u_drr.stage_ok[c]) wbd_stage[c]++;
          if (u_dut.u_sched.u_drr.rr_ptr_r == 3'(c)) wbd_turn[c]++;
        end
        if (int'(u_dut.u_out.u_wb.out_cnt_r[c]) + int'(u_dut.u_out.u_wb.resv_r[c]) + 2 > 64) begin
          wbd_cap_full[c]++;
        end
        if (u_dut.u_out.u_wb.staged_r[c] != '0 && !u_dut.u_out.u_wb.can_load[c]) wbd_staged_wait[c]++;
        if (u_dut.u_axi_rd.q_valid[c] && !u_dut.u_axi_rd.cap_ok[c]) wbd_rd_cap[c]++;
      end
      if (u_dut.u_sched.u_drr.i_gen) wbd_groups[u_dut.u_sched.u_drr.i_gen_ctx]++;
      if (u_dut.retire_valid && u_dut.retire.be) wbd_retires[u_dut.retire.ctx]++;
      if (u_dut.u_out.u_wb.pick) wbd_loads[u_dut.u_out.u_wb.pick_ctx]++;
      if (u_dut.u_sched.u_drr.i_be_pass_valid) wbd_passes[u_dut.u_sched.u_drr.i_be_pass_ctx]++;
      if (int'(u_dut.u_out.u_wb.pairs_in_flight) >= 3) wbd_queue_full++;
      if (u_dut.u_out.u_wb.ld_active_r) wbd_loader_busy++;
      if (!u_dut.slot_valid) wbd_walker_idle++;
      wb_diag_age++;
      if (wb_diag_age == WB_DIAG_SPAN) begin
        $display("[%0d] wb diag over %0d cycles: write queue full %0d, loader busy %0d, no slot offered %0d",
                 cycle, WB_DIAG_SPAN, wbd_queue_full, wbd_loader_busy, wbd_walker_idle);
        for (int c = 0; c < 8; c++) begin
          if (wbd_groups[c] != 0 || wbd_loads[c] != 0) begin
            $display("[%0d] wb diag ctx %0d: groups %0d, passes %0d, retires %0d, row pairs loaded %0d; cycles out of credits %0d, staging full %0d, with the turn %0d, write cap full %0d, staged pair waiting %0d, reads at cap %0d, deficit %0d",
                     cycle, c, wbd_groups[c], wbd_passes[c], wbd_retires[c], wbd_loads[c],
                     wbd_credit[c], wbd_stage[c], wbd_turn[c], wbd_cap_full[c],
                     wbd_staged_wait[c], wbd_rd_cap[c], u_dut.u_sched.u_drr.deficit_r[c]);
          end
        end
        wbd_clear();
        wb_diag_age = 0;
      end
    end
  end

  // With +UNDERRUN_DIAG, print at the first underrun of a run what the slot
  // path, the read master and the cache did in the 4096 cycles before it.
  localparam int DIAG_SPAN = 4096;
  typedef struct {
    int slots_rt;
    int slots_be;
    int slot_wait;
    int tex_rt;
    int tex_be;
    int tex_wait;
    int quads_rt[2];
    int quads_be;
    int rt_cap[8];
    int rt_ids[8];
    int rt_bucket[8];
    int mshr_high;
    longint mshr_be_sum;
    int lead_low[2];
  } diag_t;
  bit     diag_on = 1'b0;
  diag_t  diag_cur;
  diag_t  diag_prev;
  int     diag_age = 0;
  longint diag_last_underrun[2] = '{-100000, -100000};

  function automatic diag_t diag_clear();
    diag_t d;
    d.slots_rt = 0;
    d.slots_be = 0;
    d.slot_wait = 0;
    d.tex_rt = 0;
    d.tex_be = 0;
    d.tex_wait = 0;
    d.quads_rt = '{0, 0};
    d.quads_be = 0;
    d.rt_cap = '{default: 0};
    d.rt_ids = '{default: 0};
    d.rt_bucket = '{default: 0};
    d.mshr_high = 0;
    d.mshr_be_sum = 0;
    d.lead_low = '{0, 0};
    return d;
  endfunction

  function automatic string diag_ctx_list(input int counts[8]);
    string text = "";
    for (int c = 0; c < 8; c++) begin
      if (counts[c] != 0) text = {text, $sformatf(" ctx%0d:%0d", c, counts[c])};
    end
    return (text == "") ? " none" : text;
  endfunction

  initial begin
    diag_on = $test$plusargs("UNDERRUN_DIAG");
    diag_cur = diag_clear();
    diag_prev = diag_clear();
  end

  always @(posedge clk) begin
    if (diag_on && rst_n) begin
      int mshrs = 0;
      if (u_dut.slot_valid && u_dut.slot_ready) begin
        if (u_dut.slot.be) diag_cur.slots_be++;
        else diag_cur.slots_rt++;
      end
      if (u_dut.slot_valid && !u_dut.slot_ready) diag_cur.slot_wait++;
      if (u_dut.tex_valid && u_dut.tex_ready) begin
        if (u_dut.tex_out.slot.be) diag_cur.tex_be++;
        else diag_cur.tex_rt++;
      end
      if (u_dut.tex_valid && !u_dut.tex_ready) diag_cur.tex_wait++;
      for (int e = 0; e < 2; e++) begin
        if (u_dut.rt_valid[e] && u_dut.rt_ready[e]) diag_cur.quads_rt[e]++;
        if (u_dut.lead_low[e]) diag_cur.lead_low[e]++;
      end
      if (u_dut.be_valid && u_dut.be_ready) diag_cur.quads_be++;
      for (int c = 0; c < 8; c++) begin
        if (u_dut.u_axi_rd.q_valid[c] && !u_dut.ctx_cfg[c].be_class) begin
          if (!u_dut.u_axi_rd.cap_ok[c]) diag_cur.rt_cap[c]++;
          else if (!u_dut.u_axi_rd.bucket_ok[c]) diag_cur.rt_bucket[c]++;
          else if (!u_dut.u_axi_rd.id_ok[c]) diag_cur.rt_ids[c]++;
        end
        mshrs += int'(u_dut.u_tcache.mshr_count[c]);
      end
      if (mshrs >= 120) diag_cur.mshr_high++;
      diag_cur.mshr_be_sum += longint'(u_dut.u_tcache.mshr_be_count);

      // report the first underrun after a quiet stretch, over the last two spans
      for (int e = 0; e < 2; e++) begin
        if (u_dut.underrun_evt[e]) begin
          if (longint'(cycle) - diag_last_underrun[e] > 2000) begin
            $display("[%0d] diag: eye %0d underruns; last %0d cycles: slots rt %0d be %0d, slot wait %0d, tex rt %0d be %0d, tex wait %0d, quads eye0 %0d eye1 %0d be %0d, lead low %0d %0d, MSHRs >= 120 %0d",
                     cycle, e, diag_age + DIAG_SPAN,
                     diag_prev.slots_rt + diag_cur.slots_rt, diag_prev.slots_be + diag_cur.slots_be,
                     diag_prev.slot_wait + diag_cur.slot_wait,
                     diag_prev.tex_rt + diag_cur.tex_rt, diag_prev.tex_be + diag_cur.tex_be,
                     diag_prev.tex_wait + diag_cur.tex_wait,
                     diag_prev.quads_rt[0] + diag_cur.quads_rt[0],
                     diag_prev.quads_rt[1] + diag_cur.quads_rt[1],
                     diag_prev.quads_be + diag_cur.quads_be,
                     diag_prev.lead_low[0] + diag_cur.lead_low[0],
                     diag_prev.lead_low[1] + diag_cur.lead_low[1],
                     diag_prev.mshr_high + diag_cur.mshr_high);
            $display("[%0d] diag: real-time head read held, at cap%s; bucket%s; IDs%s; best-effort MSHRs %0.1f on average",
                     cycle, diag_ctx_list(diag_cur.rt_cap), diag_ctx_list(diag_cur.rt_bucket),
                     diag_ctx_list(diag_cur.rt_ids),
                     real'(diag_prev.mshr_be_sum + diag_cur.mshr_be_sum) / real'(diag_age + DIAG_SPAN));
          end
          diag_last_underrun[e] = longint'(cycle);
        end
      end
      diag_age++;
      if (diag_age == DIAG_SPAN) begin
        diag_prev = diag_cur;
        diag_cur = diag_clear();
        diag_age = 0;
      end
    end
  end

  // Per-frame read and pacing counters of context 0, printed as each frame
  // of output 0 ends, with +FRAME_DIAG.
  localparam int FD_LAT_BINS = 4096;
  typedef struct {
    longint reads;
    longint cycles;
    longint head_cap;
    longint head_bucket;
    longint head_ids;
    longint mshr_cap;
    longint look_room;
    longint mshr_sum;
    longint fills;
    longint fill_lat_sum;
    int     fill_hist[FD_LAT_BINS];
    int     skipped[2];
    int     late_pairs[2];
    int     late_groups[2];
    longint idle_behind;
    longint idle_paced;
    longint slots_rt;
  } frame_diag_t;
  bit                 fd_on = 1'b0;
  frame_diag_t        fd;
  int                 fd_frame = 0;
  longint unsigned    fd_alloc_cycle[longint];
  bit                 fd_unit_late = 1'b0;

  function automatic void fd_clear();
    fd.reads = 0;
    fd.cycles = 0;
    fd.head_cap = 0;
    fd.head_bucket = 0;
    fd.head_ids = 0;
    fd.mshr_cap = 0;
    fd.look_room = 0;
    fd.mshr_sum = 0;
    fd.fills = 0;
    fd.fill_lat_sum = 0;
    foreach (fd.fill_hist[b]) fd.fill_hist[b] = 0;
    fd.skipped = '{0, 0};
    fd.late_pairs = '{0, 0};
    fd.late_groups = '{0, 0};
    fd.idle_behind = 0;
    fd.idle_paced = 0;
    fd.slots_rt = 0;
  endfunction

  function automatic void fd_report();
    longint seen = 0;
    int p99 = 0;
    for (int b = 0; b < FD_LAT_BINS && fd.fills != 0; b++) begin
      seen += fd.fill_hist[b];
      if (real'(seen) >= 0.99 * real'(fd.fills)) begin
        p99 = b;
        break;
      end
    end
    $display("[%0d] frame diag %0d: %0d cycles, %0d reads (%0.2f bytes per cycle), ctx 0 head read held by OUT_CAP %0d, bucket %0d, IDs %0d cycles; ctx 0 at MSHR_CAP %0d cycles, compare stage short of MSHR room %0d, MSHRs %0.1f on average",
             cycle, fd_frame, fd.cycles, fd.reads,
             (fd.cycles == 0) ? 0.0 : 32.0 * real'(fd.reads) / real'(fd.cycles),
             fd.head_cap, fd.head_bucket, fd.head_ids, fd.mshr_cap, fd.look_room,
             (fd.cycles == 0) ? 0.0 : real'(fd.mshr_sum) / real'(fd.cycles));
    $display("[%0d] frame diag %0d: %0d fills, latency mean %0.1f, 99th percentile %0d; row pairs skipped %0d and %0d, issued behind the sink %0d and %0d costing %0d and %0d groups; display slots %0d; slot path idle while an eye is below the lead floor %0d cycles, %0d of them with a due eye held by pacing",
             cycle, fd_frame, fd.fills, (fd.fills == 0) ? 0.0 : real'(fd.fill_lat_sum) / real'(fd.fills),
             p99, fd.skipped[0], fd.skipped[1], fd.late_pairs[0], fd.late_pairs[1],
             fd.late_groups[0], fd.late_groups[1], fd.slots_rt, fd.idle_behind, fd.idle_paced);
  endfunction

  initial begin
    fd_on = $test$plusargs("FRAME_DIAG");
    fd_clear();
  end

  always @(posedge clk) begin
    if (fd_on && rst_n && env.engine_on) begin
      longint key;
      longint unsigned latency;
      bit behind;
      bit paced;

      // report each frame of output 0 as its scan ends
      if (int'(sink0.frames_done) > fd_frame) begin
        fd_report();
        fd_clear();
        fd_frame = int'(sink0.frames_done);
      end
      fd.cycles++;

      // reads and the head read of context 0
      if (arvalid && arready) fd.reads += longint'(arlen) + 1;
      if (u_dut.u_axi_rd.q_valid[0]) begin
        if (!u_dut.u_axi_rd.cap_ok[0]) fd.head_cap++;
        else if (!u_dut.u_axi_rd.bucket_ok[0]) fd.head_bucket++;
        else if (!u_dut.u_axi_rd.id_ok[0]) fd.head_ids++;
      end
      if (u_dut.u_tcache.mshr_count[0] >= u_dut.ctx_cfg[0].mshr_cap) fd.mshr_cap++;
      if (u_dut.u_tcache.u_tags.valid_r && !u_dut.u_tcache.u_tags.finish
          && ($countones(u_dut.u_tcache.u_tags.miss_ready) > int'(u_dut.u_tcache.u_tags.room))) begin
        fd.look_room++;
      end
      fd.mshr_sum += longint'(u_dut.u_tcache.mshr_count[0]);

      // fill latency from allocation to the valid line
      for (int b = 0; b < TC_BANKS; b++) begin
        if (u_dut.u_tcache.u_tags.o_alloc[b]) begin
          key = (longint'(b) << 32) | longint'(u_dut.u_tcache.u_tags.o_alloc_info[b].line);
          fd_alloc_cycle[key] = cycle;
        end
      end
      if (u_dut.u_tcache.done_valid) begin
        key = (longint'(u_dut.u_tcache.done_bank) << 32) | longint'(u_dut.u_tcache.done_line);
        if (fd_alloc_cycle.exists(key)) begin
          latency = cycle - fd_alloc_cycle[key];
          fd.fills++;
          fd.fill_lat_sum += longint'(latency);
          fd.fill_hist[(latency >= FD_LAT_BINS) ? FD_LAT_BINS - 1 : int'(latency)]++;
          fd_alloc_cycle.delete(key);
        end
      end

      // row pairs skipped or issued behind the sink, and their groups
      for (int e = 0; e < 2; e++) begin
        if (u_dut.u_sched.u_rt.o_skip[e]) fd.skipped[e]++;
      end
      if (u_dut.u_sched.u_walker.o_decide && u_dut.u_sched.u_rt.o_rt_pick) begin
        int eye = int'(u_dut.u_sched.u_rt.o_rt_eye);
        fd_unit_late = u_dut.u_sched.u_rt.lead[eye] < 0;
        if (fd_unit_late) fd.late_pairs[eye]++;
      end else if (u_dut.u_sched.u_walker.o_decide) begin
        fd_unit_late = 1'b0;
      end
      if (u_dut.u_sched.u_walker.i_adv && u_dut.u_sched.u_walker.o_gen && fd_unit_late
          && !u_dut.u_sched.u_walker.unit_be_r) begin
        fd.late_groups[int'(u_dut.u_sched.u_walker.unit_eye_r)]++;
      end
      if (u_dut.slot_valid && u_dut.slot_ready && !u_dut.slot.be) fd.slots_rt++;

      // slot path idle while an eye is below the lead floor
      behind = (u_dut.lead_low != '0);
      paced = 1'b0;
      for (int e = 0; e < 2; e++) begin
        if (u_dut.lead_low[e] && u_dut.u_sched.u_rt.due[e] && !u_dut.u_sched.u_rt.o_rt_ok[e]) begin
          paced = 1'b1;
        end
      end
      if (behind && !u_dut.slot_valid) begin
        fd.idle_behind++;
        if (paced) fd.idle_paced++;
      end
    end
  end

  // follow every read, response and write at the ports
  always @(posedge clk) begin
    if (rst_n && mem_rst_n) begin
      if (rvalid && rready && rresp != 2'b00) begin
        env.note_read_error(int'(rid));
      end
      if (rvalid && rready && rlast) begin
        env.sb_read_done(int'(rid));
      end
      if (arvalid && arready) begin
        env.sb_read_issue(araddr, int'(arlen), int'(arid), int'(aruser), int'(arprot));
      end
      if (awvalid && awready) begin
        env.sb_write_issue(awaddr, int'(awuser), int'(awprot));
      end
    end
  end

  // Record every slot that the texel cache hands to the filter as released.
  // A display slot belongs to the frame that its eye's output sends after
  // the frames started before it, counted from the sink's frames at reset.
  localparam int STOP_SPAN = 16;
  int              rel_frame_base[2] = '{0, 0};
  int              rel_frames_started[2] = '{0, 0};
  int              rel_frames_pruned[2] = '{0, 0};
  longint unsigned rel_stop_cycle[8];
  bit              rel_stop_seen[8];
  bit              rel_drift_seen = 1'b0;
  longint unsigned rel_be_last[8];
  longint unsigned rel_be_gap[8];

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_frame_base[0] = int'(sink0.frames_done);
      rel_frame_base[1] = int'(sink1.frames_done);
      rel_frames_started = '{0, 0};
      rel_stop_seen = '{default: 1'b0};
      rel_be_last = '{default: cycle};
      rel_be_gap = '{default: 0};
    end else begin
      slot_t slot;
      release_t record;

      // note when the cache last saw each context halted or resetting
      for (int c = 0; c < 8; c++) begin
        if (u_dut.u_tcache.i_ctx_halted[c] || u_dut.u_tcache.i_ctx_clear[c]) begin
          rel_stop_cycle[c] = cycle;
          rel_stop_seen[c] = 1'b1;
        end
      end

      if (u_dut.u_tcache.o_out_valid && u_dut.u_tcache.i_out_ready) begin
        slot = u_dut.u_tcache.o_out.slot;
        if (!slot.be && slot.sof && slot.first) begin
          int done;
          done = (slot.eye == 0) ? int'(sink0.frames_done) : int'(sink1.frames_done);
          rel_frames_started[slot.eye]++;

          // report once if the count leaves the frames that the sink can be at
          if (!rel_drift_seen && (rel_frame_base[slot.eye] + rel_frames_started[slot.eye] - 1 < done ||
                                  rel_frame_base[slot.eye] + rel_frames_started[slot.eye] - 1 > done + 1)) begin
            rel_drift_seen = 1'b1;
            env.note($sformatf("eye %0d starts frame %0d at the texel cache while its sink has ended %0d, so releases may be tied to the wrong frame",
                               slot.eye, rel_frame_base[slot.eye] + rel_frames_started[slot.eye] - 1,
                               done));
          end
        end

        // time each best-effort group from the context's previous slot
        if (slot.be) begin
          if (slot.first) begin
            rel_be_gap[slot.ctx] = cycle - rel_be_last[slot.ctx];
          end
          rel_be_last[slot.ctx] = cycle;
        end

        if (slot.released) begin
          bit [7:0] stopped;
          record.cycle = cycle;
          record.be = slot.be;
          record.eye = int'(slot.eye);
          record.frame = rel_frame_base[slot.eye] + rel_frames_started[slot.eye] - 1;
          record.x = int'(slot.x);
          record.y = int'(slot.y);
          record.layer = int'(slot.layer);
          record.plane = slot.plane;
          record.group = slot.group;
          record.quad = int'(slot.quad);
          record.live_quads = 3'(slot.live_quads);
          record.ctx = int'(slot.ctx);
          record.owner = int'(slot.owner);

          // The halt reaches the output stage a few cycles after the cache inputs.
          for (int c = 0; c < 8; c++) begin
            stopped[c] = rel_stop_seen[c] && cycle - rel_stop_cycle[c] <= STOP_SPAN;
          end
          env.release_note(record, stopped, slot.be ? rel_be_gap[slot.ctx] : 0);
        end
      end

      // drop the records of frames that the sinks no longer hold
      if (int'(sink0.frames_done) != rel_frames_pruned[0]) begin
        rel_frames_pruned[0] = int'(sink0.frames_done);
        env.release_prune(0, int'(32'h8000_0000), rel_frames_pruned[0] - sink0.MAX_FRAMES - 2);
      end
      if (int'(sink1.frames_done) != rel_frames_pruned[1]) begin
        rel_frames_pruned[1] = int'(sink1.frames_done);
        env.release_prune(1, int'(32'h8000_0000), rel_frames_pruned[1] - sink1.MAX_FRAMES - 2);
      end
    end
  end

  // pair write beats with their addresses for the write-port protection check
  longint unsigned wr_beat_addr[$];
  int              wr_beat_prot[$];
  int              wr_beat = 0;

  always @(posedge clk) begin
    if (!(rst_n && mem_rst_n)) begin
      wr_beat_addr.delete();
      wr_beat_prot.delete();
      wr_beat = 0;
    end else begin
      if (awvalid && awready) begin
        wr_beat_addr.push_back(awaddr);
        wr_beat_prot.push_back(int'(awprot));
      end
      if (wvalid && wready && wr_beat_addr.size() != 0) begin
        env.sb_write_beat(wr_beat_addr[0] + 32 * wr_beat, wdata, wstrb, wr_beat_prot[0]);
        if (wlast) begin
          void'(wr_beat_addr.pop_front());
          void'(wr_beat_prot.pop_front());
          wr_beat = 0;
        end else begin
          wr_beat++;
        end
      end
    end
  end

  // Ports must be quiet on every edge that samples reset low. The first edge
  // of a pulse is checked only in the reset tests, which state that rule.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges <= reset_edges + 1;
      if ((strict_reset_ports || reset_edges > 0) &&
          (pready || rready || bready || arvalid || awvalid || wvalid || |disp_tvalid)) begin
        port_errors++;
        if (port_errors <= 5) begin
          $display("ERROR ports: in reset (edge %0d) pready %b rready %b bready %b arvalid %b awvalid %b wvalid %b tvalid %b",
                   reset_edges, pready, rready, bready, arvalid, awvalid, wvalid, disp_tvalid);
        end
      end
    end else begin
      reset_edges <= 0;
    end
  end

  // side-by-side outputs move together
  always @(negedge clk) begin
    if (rst_n && env.layout_sbs && env.engine_on) begin
      if (disp_tvalid[0] !== disp_tvalid[1]) begin
        env.sb_fail($sformatf("side-by-side TVALID %b on output 0 and %b on output 1",
                          disp_tvalid[0], disp_tvalid[1]));
      end
      if (sink0.line != sink1.line || sink0.beat != sink1.beat) begin
        env.sb_fail($sformatf("side-by-side outputs at line %0d beat %0d and line %0d beat %0d",
                          sink0.line, sink0.beat, sink1.line, sink1.beat));
      end
    end
  end
