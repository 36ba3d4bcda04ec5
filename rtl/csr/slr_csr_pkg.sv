// Register block internal types

package slr_csr_pkg;

  import slr_reg_pkg::*;

  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int PAGE_W = 4;
  localparam int OFFSET_W = 12;

  // access rules, one verdict bit each
  localparam int ERR_UNMAPPED = 0;
  localparam int ERR_READ_ONLY = 1;
  localparam int ERR_GLOBAL_PRIV = 2;
  localparam int ERR_SECURE_PAGE = 3;
  localparam int ERR_CTX_PRIV = 4;
  localparam int ERR_STREAM_OPEN = 5;
  localparam int ERR_WAY_MASK = 6;
  localparam int ERR_SLOT_OWNER = 7;
  localparam int ERR_PROTECT = 8;
  localparam int NUM_ERR = 9;

  // request captured in the APB setup phase
  typedef struct packed {
    logic                write;
    logic [PAGE_W-1:0]   page;
    logic [OFFSET_W-1:0] offset;
    logic [DATA_W-1:0]   wdata;
    logic [STRB_W-1:0]   strb;
    logic                err;
  } csr_req_t;

  // write port into a register bank
  typedef struct packed {
    logic                wr;
    logic [OFFSET_W-1:0] offset;
    logic [DATA_W-1:0]   wdata;
    logic [STRB_W-1:0]   strb;
  } csr_wr_t;

  // expand byte strobes to a bit mask
  function automatic logic [DATA_W-1:0] lane_mask(input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < STRB_W; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // merge write data into a register by byte lane
  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] wdata,
                                              input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] mask;
    mask = lane_mask(strb);
    return (old_value & ~mask) | (wdata & mask);
  endfunction

  // pose and binding blocks sit at 0x100 + 0x40 s, s = 4 eye + layer
  // The address helpers take the whole offset and look at a few of its bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic in_slot_block(input logic [OFFSET_W-1:0] offset);
    return offset[11:10] == 2'b00 && (offset[9] ^ offset[8]);
  endfunction

  function automatic logic [2:0] slot_of(input logic [OFFSET_W-1:0] offset);
    return {offset[9], offset[7:6]};
  endfunction

  // word index inside a slot block
  function automatic logic [3:0] block_word(input logic [OFFSET_W-1:0] offset);
    return offset[5:2];
  endfunction

  function automatic logic aligned(input logic [OFFSET_W-1:0] offset);
    return offset[1:0] == 2'b00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // global page map
  function automatic logic glb_mapped(input logic [OFFSET_W-1:0] offset);
    logic hit;
    if (!aligned(offset)) begin
      hit = 1'b0;
    end else if (in_slot_block(offset)) begin
      hit = block_word(offset) <= 4'd10;
    end else begin
      case (offset)
        G_ID, G_CTRL, G_STATUS, G_PANEL_SIZE, G_LEAD_TARGET, G_CYCLES_PER_US, G_BE_QUANTUM,
        G_W_THRESH, G_DISP_SECURE, G_UNDERRUN_COLOR, G_UNDERRUN_CNT0, G_UNDERRUN_CNT1,
        G_IRQ_STATUS, G_IRQ_ENABLE, G_POSE_COMMIT, G_FRAME_COUNT, G_BG_COLOR0, G_BG_COLOR1,
        G_SLOT_OWNER, G_BE_MSHR_MAX, G_SHARP0_K0, G_SHARP0_K1, G_SHARP0_K2, G_SHARP1_K0,
        G_SHARP1_K1, G_SHARP1_K2, G_YUV_M01, G_YUV_M23, G_YUV_M45, G_YUV_M67, G_YUV_M8,
        G_YUV_OFFSET, G_YUV_SITING:
        hit = 1'b1;
        default: hit = 1'b0;
      endcase
    end
    return hit;
  endfunction

  function automatic logic glb_read_only(input logic [OFFSET_W-1:0] offset);
    return offset == G_ID || offset == G_STATUS || offset == G_FRAME_COUNT;
  endfunction

  // context page map
  function automatic logic ctx_mapped(input logic [OFFSET_W-1:0] offset);
    logic hit;
    if (!aligned(offset)) begin
      hit = 1'b0;
    end else if (in_slot_block(offset)) begin
      hit = block_word(offset) <= 4'd9;
    end else begin
      case (offset)
        C_CTRL, C_POLICY, C_STREAM, C_RATE, C_CAP, C_FILL, C_WATCHDOG, C_STATUS, C_IRQ_STATUS,
        C_IRQ_ENABLE, C_RESET, C_FAULT_CODE, C_FAULT_ADDR_LO, C_FAULT_ADDR_HI, C_RING_BASE_LO,
        C_RING_BASE_HI, C_RING_SIZE, C_RING_PROD, C_RING_CONS, C_BIND_COMMIT:
        hit = 1'b1;
        default: hit = 1'b0;
      endcase
    end
    return hit;
  endfunction

  function automatic logic ctx_read_only(input logic [OFFSET_W-1:0] offset);
    logic hit;
    case (offset)
      C_STATUS, C_FAULT_CODE, C_FAULT_ADDR_LO, C_FAULT_ADDR_HI, C_RING_CONS: hit = 1'b1;
      default: hit = 1'b0;
    endcase
    return hit;
  endfunction

  function automatic logic ctx_privileged(input logic [OFFSET_W-1:0] offset);
    logic hit;
    case (offset)
      C_POLICY, C_STREAM, C_RATE, C_CAP, C_WATCHDOG: hit = 1'b1;
      default: hit = 1'b0;
    endcase
    return hit;
  endfunction

  // fewer than two bits set
  function automatic logic below_two_bits(input logic [7:0] value);
    return (value & (value - 8'd1)) == 8'd0;
  endfunction

endpackage
