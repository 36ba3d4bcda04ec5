// Sylvite-LSR register map

package slr_reg_pkg;

  localparam logic [31:0] SLR_ID_VALUE = 32'h534C_0100;

  // pages
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_SHIFT = 12;
  localparam int APB_ADDR_W = 16;
  localparam int NUM_PAGES = 9;

  // global page
  localparam logic [11:0] G_ID             = 12'h000;
  localparam logic [11:0] G_CTRL           = 12'h004;
  localparam logic [11:0] G_STATUS         = 12'h008;
  localparam logic [11:0] G_PANEL_SIZE     = 12'h00C;
  localparam logic [11:0] G_LEAD_TARGET    = 12'h010;
  localparam logic [11:0] G_CYCLES_PER_US  = 12'h014;
  localparam logic [11:0] G_BE_QUANTUM     = 12'h018;
  localparam logic [11:0] G_W_THRESH       = 12'h01C;
  localparam logic [11:0] G_DISP_SECURE    = 12'h020;
  localparam logic [11:0] G_UNDERRUN_COLOR = 12'h024;
  localparam logic [11:0] G_UNDERRUN_CNT0  = 12'h028;
  localparam logic [11:0] G_UNDERRUN_CNT1  = 12'h02C;
  localparam logic [11:0] G_IRQ_STATUS     = 12'h030;
  localparam logic [11:0] G_IRQ_ENABLE     = 12'h034;
  localparam logic [11:0] G_POSE_COMMIT    = 12'h038;
  localparam logic [11:0] G_FRAME_COUNT    = 12'h03C;
  localparam logic [11:0] G_BG_COLOR0      = 12'h040;
  localparam logic [11:0] G_BG_COLOR1      = 12'h044;
  localparam logic [11:0] G_SLOT_OWNER     = 12'h048;
  localparam logic [11:0] G_BE_MSHR_MAX    = 12'h04C;
  localparam logic [11:0] G_SHARP0_K0      = 12'h050;
  localparam logic [11:0] G_SHARP0_K1      = 12'h054;
  localparam logic [11:0] G_SHARP0_K2      = 12'h058;
  localparam logic [11:0] G_SHARP1_K0      = 12'h060;
  localparam logic [11:0] G_SHARP1_K1      = 12'h064;
  localparam logic [11:0] G_SHARP1_K2      = 12'h068;
  localparam logic [11:0] G_YUV_M01        = 12'h070;
  localparam logic [11:0] G_YUV_M23        = 12'h074;
  localparam logic [11:0] G_YUV_M45        = 12'h078;
  localparam logic [11:0] G_YUV_M67        = 12'h07C;
  localparam logic [11:0] G_YUV_M8         = 12'h080;
  localparam logic [11:0] G_YUV_OFFSET     = 12'h084;
  localparam logic [11:0] G_YUV_SITING     = 12'h088;

  // pose block of slot s = eye * 4 + layer at G_POSE_BASE + s * G_POSE_STRIDE
  localparam logic [11:0] G_POSE_BASE      = 12'h100;
  localparam logic [11:0] G_POSE_STRIDE    = 12'h040;
  localparam logic [11:0] P_H0             = 12'h000;
  localparam logic [11:0] P_RECT0          = 12'h024;
  localparam logic [11:0] P_RECT1          = 12'h028;

  // context page
  localparam logic [11:0] C_CTRL           = 12'h000;
  localparam logic [11:0] C_POLICY         = 12'h004;
  localparam logic [11:0] C_STREAM         = 12'h008;
  localparam logic [11:0] C_RATE           = 12'h00C;
  localparam logic [11:0] C_CAP            = 12'h010;
  localparam logic [11:0] C_FILL           = 12'h014;
  localparam logic [11:0] C_WATCHDOG       = 12'h018;
  localparam logic [11:0] C_STATUS         = 12'h01C;
  localparam logic [11:0] C_IRQ_STATUS     = 12'h020;
  localparam logic [11:0] C_IRQ_ENABLE     = 12'h024;
  localparam logic [11:0] C_RESET          = 12'h028;
  localparam logic [11:0] C_FAULT_CODE     = 12'h02C;
  localparam logic [11:0] C_FAULT_ADDR_LO  = 12'h030;
  localparam logic [11:0] C_FAULT_ADDR_HI  = 12'h034;
  localparam logic [11:0] C_RING_BASE_LO   = 12'h040;
  localparam logic [11:0] C_RING_BASE_HI   = 12'h044;
  localparam logic [11:0] C_RING_SIZE      = 12'h048;
  localparam logic [11:0] C_RING_PROD      = 12'h04C;
  localparam logic [11:0] C_RING_CONS      = 12'h050;
  localparam logic [11:0] C_BIND_COMMIT    = 12'h054;

  // binding block of slot s at C_BIND_BASE + s * C_BIND_STRIDE
  localparam logic [11:0] C_BIND_BASE      = 12'h100;
  localparam logic [11:0] C_BIND_STRIDE    = 12'h040;
  localparam logic [11:0] B_CTRL           = 12'h000;
  localparam logic [11:0] B_BASE_LO        = 12'h004;
  localparam logic [11:0] B_BASE_HI        = 12'h008;
  localparam logic [11:0] B_PITCH          = 12'h00C;
  localparam logic [11:0] B_SIZE           = 12'h010;
  localparam logic [11:0] B_CBASE_LO       = 12'h014;
  localparam logic [11:0] B_CBASE_HI       = 12'h018;
  localparam logic [11:0] B_MESH_LO        = 12'h01C;
  localparam logic [11:0] B_MESH_HI        = 12'h020;
  localparam logic [11:0] B_BORDER         = 12'h024;

  // G_CTRL fields
  localparam int CTRL_ENGINE_EN = 0;
  localparam int CTRL_EYE0_EN = 1;
  localparam int CTRL_EYE1_EN = 2;
  localparam int CTRL_LAYOUT_SBS = 3;

  // G_STATUS fields
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_BIND_PENDING0 = 1;
  localparam int STATUS_BIND_PENDING1 = 2;

  // G_IRQ_STATUS fields
  localparam int GIRQ_UNDERRUN0 = 0;
  localparam int GIRQ_UNDERRUN1 = 1;
  localparam int GIRQ_FRAME0 = 2;
  localparam int GIRQ_FRAME1 = 3;

  // C_STATUS fields
  localparam int CSTAT_OPEN = 0;
  localparam int CSTAT_HALTED = 1;
  localparam int CSTAT_RESETTING = 2;
  localparam int CSTAT_JOB_RUNNING = 3;

  // C_IRQ_STATUS fields
  localparam int CIRQ_JOB_DONE = 0;
  localparam int CIRQ_FAULT = 1;
  localparam int CIRQ_RESET_DONE = 2;

  // B_CTRL fields
  localparam int BCTRL_ENABLE = 0;
  localparam int BCTRL_FMT_LSB = 1;
  localparam int BCTRL_MESH = 4;
  localparam int BCTRL_PROTECT = 5;

  // reset values
  localparam logic [31:0] RST_PANEL_SIZE = {4'd0, 12'd2160, 4'd0, 12'd2160};
  localparam logic [31:0] RST_LEAD_TARGET = 32'd6;
  localparam logic [31:0] RST_CYCLES_PER_US = 32'd450;
  localparam logic [31:0] RST_BE_QUANTUM = 32'd64;
  localparam logic [31:0] RST_W_THRESH = 32'h0000_0100;
  localparam logic [31:0] RST_BE_MSHR_MAX = 32'd64;
  localparam logic [31:0] RST_SHARP_K1 = 32'h0000_0001;
  localparam logic [31:0] RST_POLICY = 32'h0000_FF01;
  localparam logic [31:0] RST_CAP = 32'h0000_80FF;

endpackage
