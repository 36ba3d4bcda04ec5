// APB4 register block

module slr_csr
  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_csr_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_psel,
    input  logic                                            i_penable,
    input  logic                                            i_pwrite,
    input  logic        [slr_reg_pkg::APB_ADDR_W-1:0]       i_paddr,
    input  logic        [                       31:0]       i_pwdata,
    input  logic        [                        3:0]       i_pstrb,
    input  logic        [                        2:0]       i_pprot,
    output logic        [                       31:0]       o_prdata,
    output logic                                            o_pready,
    output logic                                            o_pslverr,
    output glb_cfg_t                                        o_glb,
    output ctx_cfg_t    [                NUM_CTX-1:0]       o_ctx_cfg,
    output ring_cfg_t   [                NUM_CTX-1:0]       o_ring,
    output logic        [                NUM_CTX-1:0]       o_doorbell,
    output bind_set_t                                       o_bind,
    output logic        [               NUM_EYES-1:0]       o_bind_bank,
    output logic        [               NUM_EYES-1:0]       o_bind_pending,
    input  logic        [               NUM_EYES-1:0]       i_bind_flip,
    output pose_set_t                                       o_pose,
    output logic        [               NUM_EYES-1:0]       o_pose_bank,
    output logic        [               NUM_EYES-1:0]       o_pose_pending,
    input  logic        [               NUM_EYES-1:0]       i_pose_flip,
    input  logic        [               NUM_EYES-1:0]       i_capture,
    input  logic        [               NUM_EYES-1:0][CAPTURE_W-1:0] i_capture_bank,
    input  logic        [               NUM_EYES-1:0][NUM_CAPTURE-1:0] i_capture_busy,
    output logic                                            o_sweep_valid,
    output logic        [                        7:0]       o_sweep_key,
    input  logic                                            i_sweep_ready,
    input  logic                                            i_sweep_done,
    output owner_t      [         NUM_SLOTS_BIND-1:0]       o_slot_owner,
    output logic        [                NUM_CTX-1:0]       o_ctx_reset_req,
    input  logic        [                NUM_CTX-1:0]       i_ctx_clear,
    input  logic        [                NUM_CTX-1:0]       i_ctx_halted,
    input  fault_info_t [                NUM_CTX-1:0]       i_fault_info,
    input  logic        [                NUM_CTX-1:0]       i_fault_evt,
    input  logic        [                NUM_CTX-1:0][15:0] i_ring_cons,
    input  logic        [                NUM_CTX-1:0]       i_job_running,
    input  logic        [                NUM_CTX-1:0]       i_reset_busy,
    input  logic        [                NUM_CTX-1:0]       i_job_done_evt,
    input  logic        [                NUM_CTX-1:0]       i_reset_done_evt,
    input  logic        [               NUM_EYES-1:0]       i_underrun_evt,
    input  logic        [               NUM_EYES-1:0]       i_frame_done_evt,
    input  logic                                            i_idle,
    output logic        [                NUM_CTX-1:0]       o_ctx_irq,
    output logic                                            o_irq
);

  localparam logic [PAGE_W-1:0] GLOBAL_PAGE = 4'd0;
  localparam logic [PAGE_W-1:0] FIRST_CTX_PAGE = 4'd1;
  localparam logic [PAGE_W-1:0] LAST_CTX_PAGE = 4'd8;

  // setup phase
  logic                                  setup;
  logic                                  write_setup;
  logic                                  access;
  logic     [  PAGE_W-1:0]               page;
  logic     [OFFSET_W-1:0]               offset;
  logic                                  is_global;
  logic                                  is_context;
  logic     [   CTX_W-1:0]               ctx;
  logic                                  mapped;
  logic                                  read_only;
  logic                                  slot_block;
  owner_t                                owner;
  logic     [         7:0]               way_mask;
  logic                                  few_ways;
  logic                                  bind_ctrl;
  logic     [ NUM_ERR-1:0]               err;
  csr_req_t                              req_r;
  logic                                  req_valid_r;

  // access phase
  logic                                  wr_ok;
  logic     [   CTX_W-1:0]               req_ctx;
  csr_wr_t                               glb_wr;
  csr_wr_t                               slot_wr;
  csr_wr_t  [ NUM_CTX-1:0]               ctx_wr;
  logic     [  DATA_W-1:0]               rdata;

  // register banks
  logic     [  DATA_W-1:0]               glb_rdata;
  logic     [NUM_EYES-1:0][  DATA_W-1:0] pose_rdata;
  logic     [NUM_EYES-1:0][  DATA_W-1:0] bind_rdata;
  logic     [ NUM_CTX-1:0][  DATA_W-1:0] ctx_rdata;
  logic     [NUM_EYES-1:0]               pose_commit;
  logic     [ NUM_CTX-1:0][NUM_EYES-1:0] ctx_bind_commit;
  logic     [ NUM_CTX-1:0][NUM_EYES-1:0] ctx_bind_pending;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0] slot_commit;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0] slot_pending;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0] slot_mode_change;
  logic     [NUM_EYES-1:0]               bind_requested;
  logic     [NUM_EYES-1:0]               mode_requested;
  logic     [NUM_EYES-1:0]               pose_requested;
  logic     [NUM_SLOTS_BIND-1:0]           owner_change;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0] slot_clean;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0] sweep_want;
  logic     [NUM_EYES-1:0][NUM_LAYERS-1:0][7:0] sweep_key;
  logic                                    sweep_done;
  logic     [         7:0]                 sweep_done_key;
  logic     [ NUM_CTX-1:0]               ctx_irq;
  logic                                  glb_irq;

  // Decide the whole access in the setup phase and keep only the verdict,
  // which holds because PADDR, PWDATA, PSTRB and PPROT are stable into the
  // access phase and only APB writes change the state the rules read.
  assign setup = i_psel && !i_penable;
  assign write_setup = setup && i_pwrite;
  assign access = i_psel && i_penable;
  assign page = i_paddr[15:12];
  assign offset = i_paddr[11:0];
  assign is_global = page == GLOBAL_PAGE;
  assign is_context = page >= FIRST_CTX_PAGE && page <= LAST_CTX_PAGE;
  assign ctx = CTX_W'(page - FIRST_CTX_PAGE);
  assign slot_block = in_slot_block(offset);
  assign owner = o_slot_owner[slot_of(offset)];
  assign mapped = (is_global && glb_mapped(offset)) || (is_context && ctx_mapped(offset));
  assign read_only = is_global ? glb_read_only(offset) : ctx_read_only(offset);
  assign way_mask = i_pstrb[1] ? i_pwdata[15:8] : o_ctx_cfg[ctx].way_mask;
  assign few_ways = below_two_bits(way_mask);
  assign bind_ctrl = slot_block && block_word(offset) == 4'd0;

  // access rules
  assign err[ERR_UNMAPPED] = !mapped;
  assign err[ERR_READ_ONLY] = i_pwrite && read_only;
  assign err[ERR_GLOBAL_PRIV] = i_pwrite && is_global &&
      (!i_pprot[0] || (offset == G_DISP_SECURE && i_pprot[1]));
  assign err[ERR_SECURE_PAGE] = is_context && o_ctx_cfg[ctx].secure && i_pprot[1];
  assign err[ERR_CTX_PRIV] = i_pwrite && is_context && ctx_privileged(offset) && !i_pprot[0];
  assign err[ERR_STREAM_OPEN] = i_pwrite && is_context && offset == C_STREAM && o_ctx_cfg[ctx].open;
  assign err[ERR_WAY_MASK] = i_pwrite && is_context && offset == C_POLICY && few_ways;
  assign err[ERR_SLOT_OWNER] = is_context && slot_block && !(owner.valid && owner.ctx == ctx);
  assign err[ERR_PROTECT] = i_pwrite && is_context && bind_ctrl && i_pstrb[0] &&
      i_pwdata[BCTRL_PROTECT] && !o_ctx_cfg[ctx].secure;

  // capture the request and its verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= setup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      req_r.write <= i_pwrite;
      req_r.page <= page;
      req_r.offset <= offset;
      req_r.wdata <= i_pwdata;
      req_r.strb <= i_pstrb;
      req_r.err <= |err;
    end
  end

  // route the write
  assign wr_ok   = i_rst_n && access && req_valid_r && req_r.write && !req_r.err;
  assign req_ctx = CTX_W'(req_r.page - FIRST_CTX_PAGE);

  always_comb begin
    glb_wr = '{wr: 1'b0, offset: req_r.offset, wdata: req_r.wdata, strb: req_r.strb};
    slot_wr = glb_wr;
    ctx_wr = '0;
    glb_wr.wr = wr_ok && req_r.page == GLOBAL_PAGE;
    slot_wr.wr = wr_ok && in_slot_block(req_r.offset);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_wr[c] = glb_wr;
      ctx_wr[c].wr = wr_ok && req_r.page == FIRST_CTX_PAGE + c[PAGE_W-1:0] &&
          !in_slot_block(req_r.offset);
    end
  end

  // global page and poses
  slr_csr_glb u_glb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr            (glb_wr),
      .i_rd_offset     (req_r.offset),
      .o_rdata         (glb_rdata),
      .o_glb           (o_glb),
      .o_slot_owner    (o_slot_owner),
      .o_owner_change  (owner_change),
      .o_pose_commit   (pose_commit),
      .i_pose_pending  (pose_requested),
      .i_bind_pending  (mode_requested),
      .i_underrun_evt  (i_underrun_evt),
      .i_frame_done_evt(i_frame_done_evt),
      .i_idle          (i_idle),
      .o_irq           (glb_irq)
  );

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye
    csr_wr_t pose_wr;
    csr_wr_t bind_wr;

    always_comb begin
      pose_wr = slot_wr;
      bind_wr = slot_wr;
      pose_wr.wr = slot_wr.wr && req_r.page == GLOBAL_PAGE;
      bind_wr.wr = slot_wr.wr && req_r.page != GLOBAL_PAGE;
    end

    slr_csr_pose #(
        .EYE(1'(e))
    ) u_pose (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_wr          (pose_wr),
        .i_rd_offset   (req_r.offset),
        .o_rdata       (pose_rdata[e]),
        .i_commit      (pose_commit[e]),
        .i_mode_pending(mode_requested[e]),
        .i_bind_flip   (i_bind_flip[e]),
        .i_flip        (i_pose_flip[e]),
        .i_capture     (i_capture[e]),
        .i_capture_bank(i_capture_bank[e]),
        .o_pose        (o_pose[e]),
        .o_bank        (o_pose_bank[e]),
        .o_pending     (o_pose_pending[e]),
        .o_requested   (pose_requested[e])
    );

    slr_csr_bind #(
        .EYE(1'(e))
    ) u_bind (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_wr            (bind_wr),
        .i_rd_offset     (req_r.offset),
        .o_rdata         (bind_rdata[e]),
        .i_commit        (slot_commit[e]),
        .i_owner_change  (owner_change[NUM_LAYERS*e+:NUM_LAYERS]),
        .i_flip          (i_bind_flip[e]),
        .i_capture       (i_capture[e]),
        .i_capture_bank  (i_capture_bank[e]),
        .o_bind          (o_bind[e]),
        .o_bank          (o_bind_bank[e]),
        .o_pending       (slot_pending[e]),
        .o_mode_change   (slot_mode_change[e]),
        .o_clean         (slot_clean[e]),
        .i_capture_busy  (i_capture_busy[e]),
        .o_sweep_want    (sweep_want[e]),
        .o_sweep_key     (sweep_key[e]),
        .i_sweep_done    (sweep_done),
        .i_sweep_done_key(sweep_done_key)
    );

    // a commit waits until every key it would make active is swept
    assign bind_requested[e] = slot_pending[e] != '0;
    assign o_bind_pending[e] = bind_requested[e] && ((slot_pending[e] & ~slot_clean[e]) == '0);

    // Only a pending warp-mode or enable change holds the eye's pose
    // commits, so another context's buffer swap never delays a pose.
    assign mode_requested[e] = (slot_pending[e] & slot_mode_change[e]) != '0;
  end

  // sweep keys before their reuse
  slr_csr_sweep u_sweep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_want       (sweep_want),
      .i_key        (sweep_key),
      .o_sweep_valid(o_sweep_valid),
      .o_sweep_key  (o_sweep_key),
      .i_sweep_ready(i_sweep_ready),
      .i_sweep_done (i_sweep_done),
      .o_done       (sweep_done),
      .o_done_key   (sweep_done_key)
  );

  // context pages
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    slr_csr_ctx u_ctx (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_wr            (ctx_wr[c]),
        .i_rd_offset     (req_r.offset),
        .o_rdata         (ctx_rdata[c]),
        .o_cfg           (o_ctx_cfg[c]),
        .o_ring          (o_ring[c]),
        .o_doorbell      (o_doorbell[c]),
        .o_reset_req     (o_ctx_reset_req[c]),
        .o_bind_commit   (ctx_bind_commit[c]),
        .i_bind_pending  (ctx_bind_pending[c]),
        .i_clear         (i_ctx_clear[c]),
        .i_halted        (i_ctx_halted[c]),
        .i_fault_info    (i_fault_info[c]),
        .i_fault_evt     (i_fault_evt[c]),
        .i_ring_cons     (i_ring_cons[c]),
        .i_job_running   (i_job_running[c]),
        .i_reset_busy    (i_reset_busy[c]),
        .i_job_done_evt  (i_job_done_evt[c]),
        .i_reset_done_evt(i_reset_done_evt[c]),
        .o_irq           (ctx_irq[c])
    );
  end

  // Route a binding commit to the slots its context owns, and show each
  // context only its own pending slots.
  always_comb begin
    slot_commit = '0;
    ctx_bind_pending = '0;
    for (int e = 0; e < NUM_EYES; e++) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        owner_t slot_owner;
        slot_owner = o_slot_owner[NUM_LAYERS*e+l];
        for (int c = 0; c < NUM_CTX; c++) begin
          if (slot_owner.valid && int'(slot_owner.ctx) == c) begin
            slot_commit[e][l] = slot_commit[e][l] | ctx_bind_commit[c][e];
            ctx_bind_pending[c][e] = ctx_bind_pending[c][e] | slot_pending[e][l];
          end
        end
      end
    end
  end

  // select the read data
  always_comb begin
    if (req_r.page == GLOBAL_PAGE) begin
      rdata = glb_rdata | pose_rdata[0] | pose_rdata[1];
    end else if (in_slot_block(req_r.offset)) begin
      rdata = bind_rdata[0] | bind_rdata[1];
    end else begin
      rdata = ctx_rdata[req_ctx];
    end
  end

  // APB response
  assign o_pready = i_rst_n && access;
  assign o_pslverr = i_rst_n && access && (!req_valid_r || req_r.err);
  assign o_prdata = (i_rst_n && access && req_valid_r && !req_r.write && !req_r.err) ? rdata : '0;

  assign o_ctx_irq = ctx_irq;
  assign o_irq = glb_irq;

`ifndef SYNTHESIS
  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(i_paddr));
  a_kind_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable({i_pwrite, i_pprot}));
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_setup |=> $stable(i_pwdata));
  a_strb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_setup |=> $stable(i_pstrb));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_error_only_in_access :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_check
    a_pose_commit_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pose_commit[e] |=> pose_requested[e]);
    a_bind_commit_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_commit[e] != '0) && (owner_change[NUM_LAYERS*e+:NUM_LAYERS] == '0)
      |=> (slot_pending[e] != '0));
  end
`endif

endmodule
