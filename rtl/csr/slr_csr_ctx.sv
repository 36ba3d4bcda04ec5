// Registers of one context page

module slr_csr_ctx
  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_csr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  csr_wr_t                    i_wr,
    input  logic        [OFFSET_W-1:0] i_rd_offset,
    output logic        [  DATA_W-1:0] o_rdata,
    output ctx_cfg_t                   o_cfg,
    output ring_cfg_t                  o_ring,
    output logic                       o_doorbell,
    output logic                       o_reset_req,
    output logic        [NUM_EYES-1:0] o_bind_commit,
    input  logic        [NUM_EYES-1:0] i_bind_pending,
    input  logic                       i_clear,
    input  logic                       i_halted,
    input  fault_info_t                i_fault_info,
    input  logic                       i_fault_evt,
    input  logic        [        15:0] i_ring_cons,
    input  logic                       i_job_running,
    input  logic                       i_reset_busy,
    input  logic                       i_job_done_evt,
    input  logic                       i_reset_done_evt,
    output logic                       o_irq
);

  localparam int NUM_IRQ = 3;

  logic               open_r;
  logic [        7:0] weight_r;
  logic [        7:0] way_mask_r;
  logic               be_class_r;
  logic [  SID_W-1:0] sid_r;
  logic [ PROT_W-1:0] prot_r;
  logic [       15:0] rate_r;
  logic [       15:0] depth_r;
  logic [        7:0] out_cap_r;
  logic [        7:0] mshr_cap_r;
  logic [       31:0] fill_r;
  logic [       15:0] watchdog_r;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [ ADDR_W-1:6] ring_base_r;
  logic [        3:0] ring_size_r;
  logic [       15:0] ring_prod_r;
  logic               doorbell_r;
  logic               prod_write;
  logic               reset_req_r;
  logic [NUM_IRQ-1:0] irq_events;
  logic [ DATA_W-1:0] wr_value;
  logic [NUM_IRQ-1:0] wr_ones;

  // register view of one offset
  function automatic logic [DATA_W-1:0] view(input logic [OFFSET_W-1:0] offset);
    logic [DATA_W-1:0] value;
    value = '0;
    case (offset)
      C_CTRL:   value[0] = open_r;
      C_POLICY: value[16:0] = {be_class_r, way_mask_r, weight_r};
      C_STREAM: value[10:0] = {prot_r, sid_r};
      C_RATE:   value = {depth_r, rate_r};
      C_CAP:    value[15:0] = {mshr_cap_r, out_cap_r};
      C_FILL:   value = fill_r;
      C_WATCHDOG: value[15:0] = watchdog_r;
      C_STATUS: begin
        value[CSTAT_OPEN] = open_r;
        value[CSTAT_HALTED] = i_halted;
        value[CSTAT_RESETTING] = i_reset_busy;
        value[CSTAT_JOB_RUNNING] = i_job_running;
      end
      C_IRQ_STATUS: value[NUM_IRQ-1:0] = irq_status_r;
      C_IRQ_ENABLE: value[NUM_IRQ-1:0] = irq_enable_r;
      C_RESET: value[0] = i_reset_busy;
      C_FAULT_CODE: begin
        value[3:0] = i_fault_info.code;
        value[11:8] = i_fault_info.desc;
      end
      C_FAULT_ADDR_LO: value = i_fault_info.addr[31:0];
      C_FAULT_ADDR_HI: value[7:0] = i_fault_info.addr[39:32];
      C_RING_BASE_LO: value[31:6] = ring_base_r[31:6];
      C_RING_BASE_HI: value[7:0] = ring_base_r[39:32];
      C_RING_SIZE: value[3:0] = ring_size_r;
      C_RING_PROD: value[15:0] = ring_prod_r;
      C_RING_CONS: value[15:0] = i_ring_cons;
      C_BIND_COMMIT: value[NUM_EYES-1:0] = i_bind_pending;
      default: value = '0;
    endcase
    return value;
  endfunction

  // merged value and the low ones written, for the addressed register
  assign wr_value = merge(view(i_wr.offset), i_wr.wdata, i_wr.strb);
  assign wr_ones  = i_wr.wdata[NUM_IRQ-1:0] & {NUM_IRQ{i_wr.strb[0]}};

  // policy and stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      weight_r <= RST_POLICY[7:0];
      way_mask_r <= RST_POLICY[15:8];
      be_class_r <= RST_POLICY[16];
      sid_r <= '0;
      prot_r <= '0;
      rate_r <= '0;
      depth_r <= '0;
      out_cap_r <= RST_CAP[7:0];
      mshr_cap_r <= RST_CAP[15:8];
      fill_r <= '0;
      watchdog_r <= '0;
      irq_enable_r <= '0;
      ring_base_r <= '0;
      ring_size_r <= '0;
    end else if (i_wr.wr) begin
      case (i_wr.offset)
        C_CTRL: open_r <= wr_value[0];
        C_POLICY: {be_class_r, way_mask_r, weight_r} <= wr_value[16:0];
        C_STREAM: {prot_r, sid_r} <= wr_value[10:0];
        C_RATE: {depth_r, rate_r} <= wr_value;
        C_CAP: {mshr_cap_r, out_cap_r} <= wr_value[15:0];
        C_FILL: fill_r <= wr_value;
        C_WATCHDOG: watchdog_r <= wr_value[15:0];
        C_IRQ_ENABLE: irq_enable_r <= wr_value[NUM_IRQ-1:0];
        C_RING_BASE_LO: ring_base_r[31:6] <= wr_value[31:6];
        C_RING_BASE_HI: ring_base_r[39:32] <= wr_value[7:0];
        C_RING_SIZE: ring_size_r <= wr_value[3:0];
        default: ;
      endcase
    end
  end

  assign prod_write = i_wr.wr && i_wr.offset == C_RING_PROD;

  // Let a context clear win over a doorbell in the same cycle, so the ring
  // leaves the reset empty and no fetch starts from stale indices.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_prod_r <= '0;
      doorbell_r  <= 1'b0;
    end else begin
      doorbell_r <= 1'b0;
      if (i_clear) begin
        ring_prod_r <= '0;
      end else if (prod_write) begin
        ring_prod_r <= wr_value[15:0];
        doorbell_r  <= 1'b1;
      end
    end
  end

  // context reset request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_req_r <= 1'b0;
    end else begin
      reset_req_r <= i_wr.wr && i_wr.offset == C_RESET && wr_ones[0] && !i_reset_busy;
    end
  end

  // interrupt status, events win over a clear
  assign irq_events[CIRQ_JOB_DONE] = i_job_done_evt;
  assign irq_events[CIRQ_FAULT] = i_fault_evt;
  assign irq_events[CIRQ_RESET_DONE] = i_reset_done_evt;

  always_comb begin
    irq_status_nxt = irq_status_r;
    if (i_wr.wr && i_wr.offset == C_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~wr_ones[NUM_IRQ-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
    end
  end

  // binding commit request
  assign o_bind_commit = (i_wr.wr && i_wr.offset == C_BIND_COMMIT) ? wr_ones[NUM_EYES-1:0] : '0;

  // outputs
  assign o_rdata = view(i_rd_offset);
  assign o_irq = |(irq_status_r & irq_enable_r);
  assign o_doorbell = doorbell_r;
  assign o_reset_req = reset_req_r;

  always_comb begin
    o_cfg = '0;
    o_cfg.open = open_r;
    o_cfg.be_class = be_class_r;
    o_cfg.secure = !prot_r[1];
    o_cfg.weight = weight_r;
    o_cfg.way_mask = way_mask_r;
    o_cfg.sid = sid_r;
    o_cfg.prot = prot_r;
    o_cfg.rate = rate_r;
    o_cfg.depth = depth_r;
    o_cfg.out_cap = out_cap_r;
    o_cfg.mshr_cap = mshr_cap_r;
    o_cfg.fill = fill_r;
    o_cfg.watchdog_us = watchdog_r;
  end

  always_comb begin
    o_ring = '0;
    o_ring.base = {ring_base_r, 6'd0};
    o_ring.size_log2 = ring_size_r;
    o_ring.prod = ring_prod_r;
  end

`ifndef SYNTHESIS
  a_way_mask_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !below_two_bits(way_mask_r));
  a_doorbell_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) doorbell_r |-> $past(prod_write));
  a_reset_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reset_req_r |=> !reset_req_r);
  a_stream_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr.wr && i_wr.offset == C_STREAM) |-> !open_r);
`endif

endmodule
