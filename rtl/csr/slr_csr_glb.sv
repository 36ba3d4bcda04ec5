// Global page registers

module slr_csr_glb
  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_csr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  csr_wr_t                       i_wr,
    input  logic     [      OFFSET_W-1:0] i_rd_offset,
    output logic     [        DATA_W-1:0] o_rdata,
    output glb_cfg_t                      o_glb,
    output owner_t   [NUM_SLOTS_BIND-1:0] o_slot_owner,
    output logic     [NUM_SLOTS_BIND-1:0] o_owner_change,
    output logic     [      NUM_EYES-1:0] o_pose_commit,
    input  logic     [      NUM_EYES-1:0] i_pose_pending,
    input  logic     [      NUM_EYES-1:0] i_bind_pending,
    input  logic     [      NUM_EYES-1:0] i_underrun_evt,
    input  logic     [      NUM_EYES-1:0] i_frame_done_evt,
    input  logic                          i_idle,
    output logic                          o_irq
);

  localparam int NUM_IRQ = 4;
  localparam int NUM_YUV_WORDS = 5;
  localparam int SHARP_K2_BITS = 17;

  logic [              3:0]                    ctrl_r;
  logic [      COORD_W-1:0]                    width_r;
  logic [      COORD_W-1:0]                    height_r;
  logic [              3:0]                    lead_target_r;
  logic [             11:0]                    cycles_per_us_r;
  logic [             15:0]                    be_quantum_r;
  logic [             31:0]                    w_thresh_r;
  logic                                        disp_secure_r;
  logic [        PIX_W-1:0]                    underrun_color_r;
  logic [     NUM_EYES-1:0][             31:0] underrun_cnt_r;
  logic [     NUM_EYES-1:0][             31:0] underrun_cnt_nxt;
  logic [      NUM_IRQ-1:0]                    irq_status_r;
  logic [      NUM_IRQ-1:0]                    irq_status_nxt;
  logic [      NUM_IRQ-1:0]                    irq_enable_r;
  logic [     NUM_EYES-1:0][             15:0] frame_count_r;
  logic [     NUM_EYES-1:0][        PIX_W-1:0] bg_color_r;
  logic [             31:0]                    slot_owner_r;
  logic [              7:0]                    be_mshr_max_r;
  logic [     NUM_EYES-1:0][             31:0] sharp_k0_r;
  logic [     NUM_EYES-1:0][             31:0] sharp_k1_r;
  logic [     NUM_EYES-1:0][SHARP_K2_BITS-1:0] sharp_k2_r;
  logic [NUM_YUV_WORDS-1:0][             31:0] yuv_m_r;
  logic [             31:0]                    yuv_offset_r;
  logic [              1:0]                    yuv_siting_r;
  logic [       DATA_W-1:0]                    wr_value;
  logic [      NUM_IRQ-1:0]                    wr_ones;
  logic [       DATA_W-1:0]                    wr_lanes;
  logic [      NUM_IRQ-1:0]                    irq_events;

  // register view of one offset
  function automatic logic [DATA_W-1:0] view(input logic [OFFSET_W-1:0] offset);
    logic [DATA_W-1:0] value;
    value = '0;
    case (offset)
      G_ID:             value = SLR_ID_VALUE;
      G_CTRL:           value[3:0] = ctrl_r;
      G_STATUS: begin
        value[STATUS_IDLE] = i_idle;
        value[STATUS_BIND_PENDING0+:NUM_EYES] = i_bind_pending;
      end
      G_PANEL_SIZE: begin
        value[11:0]  = width_r;
        value[27:16] = height_r;
      end
      G_LEAD_TARGET:    value[3:0] = lead_target_r;
      G_CYCLES_PER_US:  value[11:0] = cycles_per_us_r;
      G_BE_QUANTUM:     value[15:0] = be_quantum_r;
      G_W_THRESH:       value = w_thresh_r;
      G_DISP_SECURE:    value[0] = disp_secure_r;
      G_UNDERRUN_COLOR: value[PIX_W-1:0] = underrun_color_r;
      G_UNDERRUN_CNT0:  value = underrun_cnt_r[0];
      G_UNDERRUN_CNT1:  value = underrun_cnt_r[1];
      G_IRQ_STATUS:     value[NUM_IRQ-1:0] = irq_status_r;
      G_IRQ_ENABLE:     value[NUM_IRQ-1:0] = irq_enable_r;
      G_POSE_COMMIT:    value[NUM_EYES-1:0] = i_pose_pending;
      G_FRAME_COUNT:    value = {frame_count_r[1], frame_count_r[0]};
      G_BG_COLOR0:      value[PIX_W-1:0] = bg_color_r[0];
      G_BG_COLOR1:      value[PIX_W-1:0] = bg_color_r[1];
      G_SLOT_OWNER:     value = slot_owner_r;
      G_BE_MSHR_MAX:    value[7:0] = be_mshr_max_r;
      G_SHARP0_K0:      value = sharp_k0_r[0];
      G_SHARP0_K1:      value = sharp_k1_r[0];
      G_SHARP0_K2:      value[SHARP_K2_BITS-1:0] = sharp_k2_r[0];
      G_SHARP1_K0:      value = sharp_k0_r[1];
      G_SHARP1_K1:      value = sharp_k1_r[1];
      G_SHARP1_K2:      value[SHARP_K2_BITS-1:0] = sharp_k2_r[1];
      G_YUV_M01:        value = yuv_m_r[0];
      G_YUV_M23:        value = yuv_m_r[1];
      G_YUV_M45:        value = yuv_m_r[2];
      G_YUV_M67:        value = yuv_m_r[3];
      G_YUV_M8:         value[15:0] = yuv_m_r[4][15:0];
      G_YUV_OFFSET:     value = yuv_offset_r;
      G_YUV_SITING:     value[1:0] = yuv_siting_r;
      default:          value = '0;
    endcase
    return value;
  endfunction

  assign wr_value = merge(view(i_wr.offset), i_wr.wdata, i_wr.strb);
  assign wr_lanes = lane_mask(i_wr.strb);
  assign wr_ones  = i_wr.wdata[NUM_IRQ-1:0] & wr_lanes[NUM_IRQ-1:0];

  // configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      width_r <= RST_PANEL_SIZE[11:0];
      height_r <= RST_PANEL_SIZE[27:16];
      lead_target_r <= RST_LEAD_TARGET[3:0];
      cycles_per_us_r <= RST_CYCLES_PER_US[11:0];
      be_quantum_r <= RST_BE_QUANTUM[15:0];
      w_thresh_r <= RST_W_THRESH;
      disp_secure_r <= 1'b0;
      underrun_color_r <= '0;
      irq_enable_r <= '0;
      bg_color_r <= '0;
      slot_owner_r <= '0;
      be_mshr_max_r <= RST_BE_MSHR_MAX[7:0];
      sharp_k0_r <= '0;
      sharp_k1_r <= '{default: RST_SHARP_K1};
      sharp_k2_r <= '0;
      yuv_m_r <= '0;
      yuv_offset_r <= '0;
      yuv_siting_r <= '0;
    end else if (i_wr.wr) begin
      case (i_wr.offset)
        G_CTRL:           ctrl_r <= wr_value[3:0];
        G_PANEL_SIZE: begin
          width_r  <= wr_value[11:0];
          height_r <= wr_value[27:16];
        end
        G_LEAD_TARGET:    lead_target_r <= wr_value[3:0];
        G_CYCLES_PER_US:  cycles_per_us_r <= wr_value[11:0];
        G_BE_QUANTUM:     be_quantum_r <= wr_value[15:0];
        G_W_THRESH:       w_thresh_r <= wr_value;
        G_DISP_SECURE:    disp_secure_r <= wr_value[0];
        G_UNDERRUN_COLOR: underrun_color_r <= wr_value[PIX_W-1:0];
        G_IRQ_ENABLE:     irq_enable_r <= wr_value[NUM_IRQ-1:0];
        G_BG_COLOR0:      bg_color_r[0] <= wr_value[PIX_W-1:0];
        G_BG_COLOR1:      bg_color_r[1] <= wr_value[PIX_W-1:0];
        G_SLOT_OWNER:     slot_owner_r <= wr_value;
        G_BE_MSHR_MAX:    be_mshr_max_r <= wr_value[7:0];
        G_SHARP0_K0:      sharp_k0_r[0] <= wr_value;
        G_SHARP0_K1:      sharp_k1_r[0] <= wr_value;
        G_SHARP0_K2:      sharp_k2_r[0] <= wr_value[SHARP_K2_BITS-1:0] & 17'h1_0FFF;
        G_SHARP1_K0:      sharp_k0_r[1] <= wr_value;
        G_SHARP1_K1:      sharp_k1_r[1] <= wr_value;
        G_SHARP1_K2:      sharp_k2_r[1] <= wr_value[SHARP_K2_BITS-1:0] & 17'h1_0FFF;
        G_YUV_M01:        yuv_m_r[0] <= wr_value;
        G_YUV_M23:        yuv_m_r[1] <= wr_value;
        G_YUV_M45:        yuv_m_r[2] <= wr_value;
        G_YUV_M67:        yuv_m_r[3] <= wr_value;
        G_YUV_M8:         yuv_m_r[4] <= {16'd0, wr_value[15:0]};
        G_YUV_OFFSET:     yuv_offset_r <= wr_value & 32'h03FF_03FF;
        G_YUV_SITING:     yuv_siting_r <= wr_value[1:0];
        default:          ;
      endcase
    end
  end

  // Clear the written byte lanes before counting, so a clear and an
  // underrun in the same cycle leave the counter at one.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      logic [31:0] base;
      base = underrun_cnt_r[e];
      if (i_wr.wr && i_wr.offset == (e == 0 ? G_UNDERRUN_CNT0 : G_UNDERRUN_CNT1)) begin
        base = base & ~wr_lanes;
      end
      underrun_cnt_nxt[e] = (i_underrun_evt[e] && base != '1) ? base + 32'd1 : base;
    end
  end

  // interrupt status, events win over a clear
  assign irq_events = {i_frame_done_evt, i_underrun_evt};

  always_comb begin
    irq_status_nxt = irq_status_r;
    if (i_wr.wr && i_wr.offset == G_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~wr_ones[NUM_IRQ-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_events;
  end

  // status and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underrun_cnt_r <= '0;
      irq_status_r   <= '0;
      frame_count_r  <= '0;
    end else begin
      underrun_cnt_r <= underrun_cnt_nxt;
      irq_status_r   <= irq_status_nxt;
      for (int e = 0; e < NUM_EYES; e++) begin
        if (i_frame_done_evt[e]) begin
          frame_count_r[e] <= frame_count_r[e] + 16'd1;
        end
      end
    end
  end

  // pose commit request
  assign o_pose_commit = (i_wr.wr && i_wr.offset == G_POSE_COMMIT) ? wr_ones[NUM_EYES-1:0] : '0;

  assign o_rdata = view(i_rd_offset);
  assign o_irq = |(irq_status_r & irq_enable_r);

  // slot-owner table
  always_comb begin
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      o_slot_owner[s].valid = slot_owner_r[4*s+3];
      o_slot_owner[s].ctx   = slot_owner_r[4*s+:CTX_W];
    end
  end

  // slots whose owner field a write changes
  always_comb begin
    for (int s = 0; s < NUM_SLOTS_BIND; s++) begin
      o_owner_change[s] = i_wr.wr && i_wr.offset == G_SLOT_OWNER
                          && wr_value[4*s+:4] != slot_owner_r[4*s+:4];
    end
  end

  // configuration outputs
  always_comb begin
    o_glb = '0;
    o_glb.engine_en = ctrl_r[CTRL_ENGINE_EN];
    o_glb.eye_en = {ctrl_r[CTRL_EYE1_EN], ctrl_r[CTRL_EYE0_EN]};
    o_glb.layout_sbs = ctrl_r[CTRL_LAYOUT_SBS];
    o_glb.width = width_r;
    o_glb.height = height_r;
    o_glb.lead_target = lead_target_r;
    o_glb.cycles_per_us = cycles_per_us_r;
    o_glb.be_quantum = be_quantum_r;
    o_glb.w_thresh = signed'(w_thresh_r);
    o_glb.disp_secure = disp_secure_r;
    o_glb.underrun_color = underrun_color_r;
    o_glb.bg_color = bg_color_r;
    o_glb.be_mshr_max = be_mshr_max_r;
    for (int e = 0; e < NUM_EYES; e++) begin
      o_glb.sharp[e].k00 = signed'(sharp_k0_r[e][7:0]);
      o_glb.sharp[e].k01 = signed'(sharp_k0_r[e][15:8]);
      o_glb.sharp[e].k02 = signed'(sharp_k0_r[e][23:16]);
      o_glb.sharp[e].k10 = signed'(sharp_k0_r[e][31:24]);
      o_glb.sharp[e].k11 = signed'(sharp_k1_r[e][7:0]);
      o_glb.sharp[e].k12 = signed'(sharp_k1_r[e][15:8]);
      o_glb.sharp[e].k20 = signed'(sharp_k1_r[e][23:16]);
      o_glb.sharp[e].k21 = signed'(sharp_k1_r[e][31:24]);
      o_glb.sharp[e].k22 = signed'(sharp_k2_r[e][7:0]);
      o_glb.sharp[e].shift = sharp_k2_r[e][11:8];
      o_glb.sharp[e].enable = sharp_k2_r[e][16];
    end
    for (int unsigned m = 0; m < 9; m++) begin
      o_glb.yuv.coef[m] = yuv_m_r[m>>1][16*(m&1)+:16];
    end
    o_glb.yuv.y_offset = yuv_offset_r[9:0];
    o_glb.yuv.c_offset = yuv_offset_r[25:16];
    o_glb.yuv.site_x   = yuv_siting_r[0];
    o_glb.yuv.site_y   = yuv_siting_r[1];
  end

`ifndef SYNTHESIS
  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (underrun_cnt_r[0] == '1 && !(i_wr.wr && i_wr.offset == G_UNDERRUN_CNT0))
    |=> underrun_cnt_r[0] == '1);
  for (genvar i = 0; i < NUM_IRQ; i++) begin : g_check
    a_irq_event_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[i] |=> irq_status_r[i]);
  end
`endif

endmodule
