// Register model of the APB register file

package slr_csr_model_pkg;

  import slr_pkg::*;

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_W1S,
    ACC_WC
  } acc_e;

  typedef struct {
    string     name;
    int        offset;
    acc_e      acc;
    bit [31:0] reset;
    bit [31:0] mask;
    bit        privileged;
  } reg_desc_t;

  localparam int POSE_WORDS = 11;
  localparam int BIND_WORDS = 10;

  // global page registers
  function automatic void global_table(ref reg_desc_t t[$]);
    t = {};
    t.push_back('{"ID", 'h000, ACC_RO, 32'h534C0100, 32'hFFFFFFFF, 0});
    t.push_back('{"CTRL", 'h004, ACC_RW, 0, 32'h0000000F, 0});
    t.push_back('{"STATUS", 'h008, ACC_RO, 1, 32'h00000007, 0});
    t.push_back('{"PANEL_SIZE", 'h00C, ACC_RW, 32'h08700870, 32'h0FFF0FFF, 0});
    t.push_back('{"LEAD_TARGET", 'h010, ACC_RW, 6, 32'h0000000F, 0});
    t.push_back('{"CYCLES_PER_US", 'h014, ACC_RW, 450, 32'h00000FFF, 0});
    t.push_back('{"BE_QUANTUM", 'h018, ACC_RW, 64, 32'h0000FFFF, 0});
    t.push_back('{"W_THRESH", 'h01C, ACC_RW, 32'h00000100, 32'hFFFFFFFF, 0});
    t.push_back('{"DISP_SECURE", 'h020, ACC_RW, 0, 32'h00000001, 0});
    t.push_back('{"UNDERRUN_COLOR", 'h024, ACC_RW, 0, 32'h3FFFFFFF, 0});
    t.push_back('{"UNDERRUN_CNT0", 'h028, ACC_WC, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"UNDERRUN_CNT1", 'h02C, ACC_WC, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"IRQ_STATUS", 'h030, ACC_W1C, 0, 32'h0000000F, 0});
    t.push_back('{"IRQ_ENABLE", 'h034, ACC_RW, 0, 32'h0000000F, 0});
    t.push_back('{"POSE_COMMIT", 'h038, ACC_W1S, 0, 32'h00000003, 0});
    t.push_back('{"FRAME_COUNT", 'h03C, ACC_RO, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"BG_COLOR0", 'h040, ACC_RW, 0, 32'h3FFFFFFF, 0});
    t.push_back('{"BG_COLOR1", 'h044, ACC_RW, 0, 32'h3FFFFFFF, 0});
    t.push_back('{"SLOT_OWNER", 'h048, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"BE_MSHR_MAX", 'h04C, ACC_RW, 64, 32'h000000FF, 0});
    t.push_back('{"SHARP0_K0", 'h050, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"SHARP0_K1", 'h054, ACC_RW, 1, 32'hFFFFFFFF, 0});
    t.push_back('{"SHARP0_K2", 'h058, ACC_RW, 0, 32'h00010FFF, 0});
    t.push_back('{"SHARP1_K0", 'h060, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"SHARP1_K1", 'h064, ACC_RW, 1, 32'hFFFFFFFF, 0});
    t.push_back('{"SHARP1_K2", 'h068, ACC_RW, 0, 32'h00010FFF, 0});
    t.push_back('{"YUV_M01", 'h070, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"YUV_M23", 'h074, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"YUV_M45", 'h078, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"YUV_M67", 'h07C, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"YUV_M8", 'h080, ACC_RW, 0, 32'h0000FFFF, 0});
    t.push_back('{"YUV_OFFSET", 'h084, ACC_RW, 0, 32'h03FF03FF, 0});
    t.push_back('{"YUV_SITING", 'h088, ACC_RW, 0, 32'h00000003, 0});
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 9; k++) begin
        t.push_back('{$sformatf("H%0d[%0d]", k, s), 'h100 + 'h40 * s + 4 * k, ACC_RW, 0,
                    32'hFFFFFFFF, 0});
      end
      t.push_back('{$sformatf("RECT0[%0d]", s), 'h124 + 'h40 * s, ACC_RW, 0, 32'h0FFF0FFF, 0});
      t.push_back('{$sformatf("RECT1[%0d]", s), 'h128 + 'h40 * s, ACC_RW, 0, 32'h0FFF0FFF, 0});
    end
  endfunction

  // context page registers, binding blocks excluded
  function automatic void context_table(ref reg_desc_t t[$]);
    t = {};
    t.push_back('{"C_CTRL", 'h000, ACC_RW, 0, 32'h00000001, 0});
    t.push_back('{"C_POLICY", 'h004, ACC_RW, 32'h0000FF01, 32'h0001FFFF, 1});
    t.push_back('{"C_STREAM", 'h008, ACC_RW, 0, 32'h000007FF, 1});
    t.push_back('{"C_RATE", 'h00C, ACC_RW, 0, 32'hFFFFFFFF, 1});
    t.push_back('{"C_CAP", 'h010, ACC_RW, 32'h000080FF, 32'h0000FFFF, 1});
    t.push_back('{"C_FILL", 'h014, ACC_RW, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"C_WATCHDOG", 'h018, ACC_RW, 0, 32'h0000FFFF, 1});
    t.push_back('{"C_STATUS", 'h01C, ACC_RO, 0, 32'h0000000F, 0});
    t.push_back('{"C_IRQ_STATUS", 'h020, ACC_W1C, 0, 32'h00000007, 0});
    t.push_back('{"C_IRQ_ENABLE", 'h024, ACC_RW, 0, 32'h00000007, 0});
    t.push_back('{"C_RESET", 'h028, ACC_W1S, 0, 32'h00000001, 0});
    t.push_back('{"C_FAULT_CODE", 'h02C, ACC_RO, 0, 32'h00000F0F, 0});
    t.push_back('{"C_FAULT_ADDR_LO", 'h030, ACC_RO, 0, 32'hFFFFFFFF, 0});
    t.push_back('{"C_FAULT_ADDR_HI", 'h034, ACC_RO, 0, 32'h000000FF, 0});
    t.push_back('{"C_RING_BASE_LO", 'h040, ACC_RW, 0, 32'hFFFFFFC0, 0});
    t.push_back('{"C_RING_BASE_HI", 'h044, ACC_RW, 0, 32'h000000FF, 0});
    t.push_back('{"C_RING_SIZE", 'h048, ACC_RW, 0, 32'h0000000F, 0});
    t.push_back('{"C_RING_PROD", 'h04C, ACC_RW, 0, 32'h0000FFFF, 0});
    t.push_back('{"C_RING_CONS", 'h050, ACC_RO, 0, 32'h0000FFFF, 0});
    t.push_back('{"C_BIND_COMMIT", 'h054, ACC_W1S, 0, 32'h00000003, 0});
  endfunction

  // binding block words, offset inside the block
  function automatic void binding_table(ref reg_desc_t t[$]);
    t = {};
    t.push_back('{"B_CTRL", 'h00, ACC_RW, 0, 32'h0000003F, 0});
    t.push_back('{"B_BASE_LO", 'h04, ACC_RW, 0, 32'hFFFFFFC0, 0});
    t.push_back('{"B_BASE_HI", 'h08, ACC_RW, 0, 32'h000000FF, 0});
    t.push_back('{"B_PITCH", 'h0C, ACC_RW, 0, 32'h0000FFC0, 0});
    t.push_back('{"B_SIZE", 'h10, ACC_RW, 0, 32'h1FFF1FFF, 0});
    t.push_back('{"B_CBASE_LO", 'h14, ACC_RW, 0, 32'hFFFFFFC0, 0});
    t.push_back('{"B_CBASE_HI", 'h18, ACC_RW, 0, 32'h000000FF, 0});
    t.push_back('{"B_MESH_LO", 'h1C, ACC_RW, 0, 32'hFFFFFFC0, 0});
    t.push_back('{"B_MESH_HI", 'h20, ACC_RW, 0, 32'h000000FF, 0});
    t.push_back('{"B_BORDER", 'h24, ACC_RW, 0, 32'hFFFFFFFF, 0});
  endfunction

  // bits of a binding word that describe the surface
  function automatic bit [31:0] surface_field(int word_offset);
    case (word_offset)
      'h00: return 32'h0000000E;
      'h04, 'h14: return 32'hFFFFFFC0;
      'h08, 'h18: return 32'h000000FF;
      'h0C: return 32'h0000FFC0;
      'h10: return 32'h1FFF1FFF;
      default: return 0;
    endcase
  endfunction

  function automatic bit [31:0] lanes(bit [3:0] strb);
    bit [31:0] m;
    for (int i = 0; i < 4; i++) m[8*i+:8] = {8{strb[i]}};
    return m;
  endfunction

  function automatic int popcount8(bit [7:0] v);
    int n = 0;
    for (int i = 0; i < 8; i++) n += v[i];
    return n;
  endfunction

  // hardware inputs seen in one cycle
  typedef struct {
    bit        idle;
    bit [7:0]  halted;
    bit [7:0]  job_running;
    bit [7:0]  reset_busy;
    bit [3:0]  fault_code[8];
    bit [3:0]  fault_desc[8];
    bit [39:0] fault_addr[8];
    bit [15:0] ring_cons[8];
  } hw_state_t;

  typedef struct {
    bit [7:0] fault_evt;
    bit [7:0] job_done;
    bit [7:0] reset_done;
    bit [7:0] ctx_clear;
    bit [1:0] underrun;
    bit [1:0] frame_done;
    bit [1:0] pose_flip;
    bit [1:0] bind_flip;
    bit [1:0] capture;
    bit       capture_bank [2];
    bit       sweep_done;
    bit [7:0] sweep_done_key;
    bit [1:0][1:0] capture_busy;
  } hw_events_t;

  typedef struct {
    bit        valid;
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
    bit [2:0]  prot;
  } apb_access_t;

  class csr_model;
    reg_desc_t        gt           [$];
    reg_desc_t        ct           [$];
    reg_desc_t        bt           [$];

    // register state
    bit        [31:0] g[int];
    bit        [31:0] c            [8][int];
    bit        [31:0] b            [8][int];
    bit        [ 7:0] surface      [8];
    bit               wrapped      [8];
    bit               cur_clean    [8];
    bit               ahead_clean  [8];
    bit        [ 4:0] ahead_count  [8];
    bit        [ 5:0] next_pick    [8];
    bit        [1:0][1:0] busy;
    bit               rebound      [8];
    bit        [31:0] underrun_cnt [2];
    bit        [ 3:0] irq_status;
    bit        [15:0] frame_count  [2];
    bit        [ 1:0] pose_pending;
    bit        [ 1:0] pose_requested;
    bit        [ 1:0] pose_deferred;
    bit        [ 1:0] pose_staged;
    bit        [31:0] pose_stage   [2]      [4] [POSE_WORDS];
    bit        [ 1:0] bind_pending;
    bit        [ 7:0] slot_pending;
    bit        [ 2:0] c_irq_status [8];

    // banks
    bit               pose_sel     [2];
    bit        [31:0] pose_bank    [2]      [4][4] [POSE_WORDS];
    bit               bind_sel     [2];
    bit        [31:0] bind_bank    [2]      [4][4] [BIND_WORDS];
    bit        [ 7:0] bind_surface [2]      [4][4];

    // pulses expected in the next cycle
    bit        [ 7:0] doorbell;
    bit        [ 7:0] reset_req;

    hw_state_t        hw;

    function new();
      global_table(gt);
      context_table(ct);
      binding_table(bt);
      reset();
    endfunction

    function void reset();
      g.delete();
      foreach (gt[i]) g[gt[i].offset] = gt[i].reset;
      for (int x = 0; x < 8; x++) begin
        c[x].delete();
        foreach (ct[i]) c[x][ct[i].offset] = ct[i].reset;
        b[x].delete();
        foreach (bt[i]) b[x][bt[i].offset] = bt[i].reset;
        surface[x] = 8'(x << 5);
        wrapped[x] = 0;
        cur_clean[x] = 1;
        ahead_clean[x] = 0;
        ahead_count[x] = 0;
        next_pick[x] = 6'(1);
        rebound[x] = 0;
        c_irq_status[x] = 0;
      end
      underrun_cnt = '{0, 0};
      irq_status = 0;
      frame_count = '{0, 0};
      pose_pending = 0;
      pose_requested = 0;
      pose_deferred = 0;
      pose_staged = 0;
      foreach (pose_stage[e, l, w]) pose_stage[e][l][w] = 0;
      bind_pending = 0;
      slot_pending = 0;
      pose_sel = '{0, 0};
      bind_sel = '{0, 0};
      foreach (pose_bank[e, k, l, w]) pose_bank[e][k][l][w] = 0;
      foreach (bind_bank[e, k, l, w]) bind_bank[e][k][l][w] = 0;
      foreach (bind_surface[e, k, l]) bind_surface[e][k][l] = 0;
      busy = 0;
      doorbell  = 0;
      reset_req = 0;
    endfunction

    function bit find(ref reg_desc_t t[$], input int offset, output reg_desc_t d);
      foreach (t[i]) begin
        if (t[i].offset == offset) begin
          d = t[i];
          return 1;
        end
      end
      return 0;
    endfunction

    // address decode shared by the rules and the accessors
    function void decode(bit [15:0] addr, output int page, output int offset, output bit in_block,
                         output int slot, output int word);
      page = addr[15:12];
      offset = addr[11:0];
      in_block = offset >= 'h100 && offset < 'h300;
      slot = (offset - 'h100) / 'h40;
      word = (offset - 'h100) % 'h40;
    endfunction

    function bit secure_ctx(int x);
      return c[x]['h008][9] == 0;
    endfunction

    function bit owns(int x, int slot);
      bit [3:0] entry = g['h048][4*slot+:4];
      return entry[3] && entry[2:0] == x;
    endfunction

    // find the descriptor of an address, or report it unmapped
    function bit lookup(bit [15:0] addr, output reg_desc_t d);
      int page, offset, slot, word;
      bit in_block;
      decode(addr, page, offset, in_block, slot, word);
      if (page == 0) return find(gt, offset, d);
      if (page > 8) return 0;
      if (in_block) return find(bt, word, d);
      return find(ct, offset, d);
    endfunction

    // access rules in the order of the specification
    function bit fails(apb_access_t a);
      reg_desc_t d;
      int page, offset, slot, word, x;
      bit in_block;
      decode(a.addr, page, offset, in_block, slot, word);
      x = page - 1;
      if (!lookup(a.addr, d)) return 1;
      if (a.write && d.acc == ACC_RO) return 1;
      if (a.write && page == 0 && !a.prot[0]) return 1;
      if (a.write && page == 0 && offset == 'h020 && a.prot[1]) return 1;
      if (page == 0) return 0;
      if (secure_ctx(x) && a.prot[1]) return 1;
      if (a.write && d.privileged && !in_block && !a.prot[0]) return 1;
      if (a.write && !in_block && offset == 'h008 && c[x]['h000][0]) return 1;
      if (a.write && !in_block && offset == 'h004) begin
        bit [31:0] merged = (c[x]['h004] & ~lanes(a.strb)) | (a.wdata & lanes(a.strb));
        if (popcount8(merged[15:8]) < 2) return 1;
      end
      if (in_block && !owns(x, slot)) return 1;
      if (a.write && in_block && word == 0 && a.strb[0] && a.wdata[5] && !secure_ctx(x)) return 1;
      return 0;
    endfunction

    // eyes with a pending commit of a slot that context x owns
    function bit [1:0] own_pending(int x);
      bit [1:0] p = 0;
      for (int s = 0; s < 8; s++) if (slot_pending[s] && owns(x, s)) p[s/4] = 1;
      return p;
    endfunction

    // a pending binding commit of the eye that changes a slot's ENABLE or MESH
    function bit mode_hold(int e);
      for (int l = 0; l < 4; l++) begin
        bit [31:0] active = bind_bank[e][bind_sel[e]][l][0];
        bit [31:0] shadow = b[4*e+l][0];
        if (slot_pending[4*e+l] && (shadow[0] != active[0] || shadow[4] != active[4])) return 1;
      end
      return 0;
    endfunction

    // value a successful read returns
    function bit [31:0] read(bit [15:0] addr);
      int page, offset, slot, word, x;
      bit in_block;
      decode(addr, page, offset, in_block, slot, word);
      x = page - 1;
      if (page == 0) begin
        case (offset)
          'h008:   return {29'd0, mode_hold(1), mode_hold(0), hw.idle};
          'h028:   return underrun_cnt[0];
          'h02C:   return underrun_cnt[1];
          'h030:   return {28'd0, irq_status};
          'h038:   return {30'd0, pose_requested | pose_deferred};
          'h03C:   return {frame_count[1], frame_count[0]};
          default: return g[offset];
        endcase
      end
      if (in_block) return b[slot][word];
      case (offset)
        'h01C:   return {28'd0, hw.job_running[x], hw.reset_busy[x], hw.halted[x], c[x]['h000][0]};
        'h020:   return {29'd0, c_irq_status[x]};
        'h028:   return {31'd0, hw.reset_busy[x]};
        'h02C:   return {20'd0, hw.fault_desc[x], 4'd0, hw.fault_code[x]};
        'h030:   return hw.fault_addr[x][31:0];
        'h034:   return {24'd0, hw.fault_addr[x][39:32]};
        'h050:   return {16'd0, hw.ring_cons[x]};
        'h054:   return {30'd0, own_pending(x)};
        default: return c[x][offset];
      endcase
    endfunction

    // Step a slot's key at most once between two of its commits, the slot in
    // its top bits, to the first of the next three counts that no binding
    // carries. A key value not used since reset is clean, since reset
    // empties the cache, and any other becomes clean when a sweep of it is
    // answered.
    function void step_key(int s);
      if (!rebound[s]) begin
        cur_clean[s] = clean_ahead(s, next_pick[s]);
        surface[s] = {surface[s][7:5], next_pick[s][4:0]};
        if (next_pick[s][5]) wrapped[s] = 1;
        ahead_clean[s] = 0;
      end
      rebound[s] = 1;
    endfunction

    // the count the key would step to, with the carry out of bit 4
    function bit [5:0] pick_next(int s);
      for (int d = 1; d <= 3; d++) begin
        bit [5:0] sum = 6'(surface[s][4:0]) + 6'(d);
        if (!held({surface[s][7:5], sum[4:0]}, busy)) return sum;
      end
      return 6'(surface[s][4:0]) + 6'(3);
    endfunction

    function bit clean_ahead(int s, bit [5:0] sum);
      return (!wrapped[s] && !sum[5]) || (ahead_clean[s] && ahead_count[s] == sum[4:0]);
    endfunction

    function bit [7:0] next_key(int s);
      return {surface[s][7:5], next_pick[s][4:0]};
    endfunction

    // a key up to three counts ahead of the slot's key that is not clean
    function bit unclean_ahead(bit [7:0] key);
      int s = key[7:5];
      for (int d = 1; d <= 3; d++) begin
        bit [5:0] sum = 6'(surface[s][4:0]) + 6'(d);
        if (sum[4:0] == key[4:0]) return !clean_ahead(s, sum);
      end
      return 0;
    endfunction

    function bit next_clean(int s);
      return clean_ahead(s, next_pick[s]);
    endfunction

    // an enabled display entry or a capture in use carries the key
    function bit held(bit [7:0] key, bit [1:0][1:0] capture_busy);
      int s = key[7:5];
      int e = s / 4;
      int l = s % 4;
      for (int k = 0; k < 4; k++) begin
        if (k >= 2 && !capture_busy[e][k-2]) continue;
        if (bind_bank[e][k][l][0][0] && bind_surface[e][k][l] == key) return 1;
      end
      return 0;
    endfunction

    // one clock edge: flips, then the access, then the events
    function void cycle(apb_access_t a, hw_events_t ev);
      bit [31:0] underrun_clear[2] = '{0, 0};
      bit [3:0] irq_clear = 0;
      bit [2:0] c_irq_clear[8];
      bit [1:0] pose_set = 0;
      bit [1:0] bind_held;
      bit [1:0] bind_seen;
      bit [7:0] doorbell_nxt = 0;
      bit [7:0] reset_req_nxt = 0;
      foreach (c_irq_clear[i]) c_irq_clear[i] = 0;

      // the next key of each slot from the bindings held before this cycle
      busy = ev.capture_busy;
      for (int x = 0; x < 8; x++) next_pick[x] = pick_next(x);

      // a sweep answer cleans its key
      if (ev.sweep_done) begin
        for (int x = 0; x < 8; x++) begin
          if (ev.sweep_done_key == surface[x]) cur_clean[x] = 1;
          if (ev.sweep_done_key == next_key(x)) begin
            ahead_clean[x] = 1;
            ahead_count[x] = next_pick[x][4:0];
          end
        end
      end

      // captures copy the active banks from before this cycle's flip
      for (int e = 0; e < 2; e++) begin
        if (ev.capture[e]) begin
          int k = 2 + ev.capture_bank[e];
          pose_bank[e][k] = pose_bank[e][pose_sel[e]];
          bind_bank[e][k] = bind_bank[e][bind_sel[e]];
          bind_surface[e][k] = bind_surface[e][bind_sel[e]];
        end
      end

      // a warp-mode or enable change of the eye pending before this cycle's access
      for (int e = 0; e < 2; e++) begin
        bind_held[e] = mode_hold(e) && !ev.bind_flip[e];
        bind_seen[e] = mode_hold(e);
      end

      // Flips copy the shadow from before this cycle's write, or the copy
      // that a frame commit took for a deferred pose request.
      for (int e = 0; e < 2; e++) begin
        if (ev.pose_flip[e]) begin
          for (int l = 0; l < 4; l++) begin
            for (int w = 0; w < POSE_WORDS; w++) begin
              pose_bank[e][!pose_sel[e]][l][w] =
                  pose_staged[e] ? pose_stage[e][l][w] : g['h100+'h40*(4*e+l)+4*w];
            end
          end
          pose_sel[e] = !pose_sel[e];
          pose_requested[e] = 0;
          pose_staged[e] = 0;
        end
        if (ev.bind_flip[e] && pose_deferred[e]) begin
          for (int l = 0; l < 4; l++) begin
            for (int w = 0; w < POSE_WORDS; w++) begin
              pose_stage[e][l][w] = g['h100+'h40*(4*e+l)+4*w];
            end
          end
          pose_deferred[e] = 0;
          pose_staged[e] = 1;
          pose_requested[e] = 1;
        end
        // a binding flip moves the pending slots and carries the others over
        if (ev.bind_flip[e]) begin
          for (int l = 0; l < 4; l++) begin
            if (slot_pending[4*e+l]) begin
              for (int w = 0; w < BIND_WORDS; w++) begin
                bind_bank[e][!bind_sel[e]][l][w] = b[4*e+l][4*w];
              end
              bind_surface[e][!bind_sel[e]][l] = surface[4*e+l];
              rebound[4*e+l] = 0;
            end else begin
              bind_bank[e][!bind_sel[e]][l] = bind_bank[e][bind_sel[e]][l];
              bind_surface[e][!bind_sel[e]][l] = bind_surface[e][bind_sel[e]][l];
            end
            slot_pending[4*e+l] = 0;
          end
          bind_sel[e] = !bind_sel[e];
        end
      end

      // the access
      if (a.valid && a.write && !fails(a)) begin
        reg_desc_t d;
        int page, offset, slot, word, x;
        bit in_block;
        bit [31:0] ones;
        void'(lookup(a.addr, d));
        decode(a.addr, page, offset, in_block, slot, word);
        x = page - 1;
        ones = a.wdata & lanes(a.strb) & d.mask;
        if (page == 0) begin
          bit [31:0] owners_before = g['h048];
          case (d.acc)
            ACC_RW: g[offset] = ((g[offset] & ~lanes(a.strb)) | (a.wdata & lanes(a.strb))) & d.mask;
            ACC_W1C: irq_clear = ones[3:0];
            ACC_W1S: pose_set = ones[1:0];
            ACC_WC: underrun_clear[(offset-'h028)/4] = lanes(a.strb);
            default: ;
          endcase

          // a slot that changes owner is cleared, disabled and takes a new key
          for (int s = 0; s < 8; s++) begin
            if (g['h048][4*s+:4] != owners_before[4*s+:4]) begin
              foreach (bt[i]) b[s][bt[i].offset] = bt[i].reset;
              step_key(s);
              slot_pending[s] = 0;
              for (int k = 0; k < 2; k++) bind_bank[s/4][k][s%4][0][0] = 0;
            end
          end
        end else if (in_block) begin
          bit [31:0] old_word = b[slot][word];
          b[slot][word] = ((b[slot][word] & ~lanes(a.strb)) | (a.wdata & lanes(a.strb))) & d.mask;
          // a change of the surface value takes a new key once per commit
          if (((old_word ^ b[slot][word]) & surface_field(word)) != 0) step_key(slot);
        end else begin
          case (d.acc)
            ACC_RW: begin
              c[x][offset] = ((c[x][offset] & ~lanes(a.strb)) | (a.wdata & lanes(a.strb))) & d.mask;
              if (offset == 'h04C) doorbell_nxt[x] = 1;
            end
            ACC_W1C: c_irq_clear[x] = ones[2:0];
            ACC_W1S: begin
              if (offset == 'h028 && ones[0] && !hw.reset_busy[x]) reset_req_nxt[x] = 1;
              if (offset == 'h054) begin
                for (int s = 0; s < 8; s++) if (ones[s/4] && owns(x, s)) slot_pending[s] = 1;
              end
            end
            default: ;
          endcase
        end
      end

      // Pose requests: one made while a binding commit that changes the eye's
      // warp mode or enable is pending waits for the frame commit, and one
      // that a dropped or rewritten binding leaves behind is taken at the next
      // slice start.
      for (int e = 0; e < 2; e++) begin
        if (pose_deferred[e] && !bind_seen[e]) begin
          pose_deferred[e] = 0;
          pose_staged[e] = 0;
          pose_requested[e] = 1;
        end
        if (pose_set[e]) begin
          pose_requested[e] = 1;
          if (bind_held[e]) begin
            pose_deferred[e] = 1;
          end else begin
            pose_staged[e] = 0;
          end
        end
        pose_pending[e] = pose_requested[e] && (pose_staged[e] || !pose_deferred[e]);
      end
      for (int e = 0; e < 2; e++) begin
        bind_pending[e] = |slot_pending[4*e+:4];
        for (int l = 0; l < 4; l++) begin
          if (slot_pending[4*e+l] && !cur_clean[4*e+l]) bind_pending[e] = 0;
        end
      end

      // events after clears
      for (int e = 0; e < 2; e++) begin
        bit [31:0] base = underrun_cnt[e] & ~underrun_clear[e];
        if (ev.underrun[e] && base != 32'hFFFFFFFF) base++;
        underrun_cnt[e] = base;
        if (ev.frame_done[e]) frame_count[e]++;
      end
      irq_status = (irq_status & ~irq_clear) | {ev.frame_done, ev.underrun};
      for (int x = 0; x < 8; x++) begin
        c_irq_status[x] = (c_irq_status[x] & ~c_irq_clear[x]) |
            {ev.reset_done[x], ev.fault_evt[x], ev.job_done[x]};
        if (ev.ctx_clear[x]) begin
          c[x]['h04C] = 0;
          doorbell_nxt[x] = 0;
        end
      end
      doorbell  = doorbell_nxt;
      reset_req = reset_req_nxt;
    endfunction

    // expected outputs
    function glb_cfg_t exp_glb();
      glb_cfg_t o = '0;
      o.engine_en = g['h004][0];
      o.eye_en = g['h004][2:1];
      o.layout_sbs = g['h004][3];
      o.width = g['h00C][11:0];
      o.height = g['h00C][27:16];
      o.lead_target = g['h010][3:0];
      o.cycles_per_us = g['h014][11:0];
      o.be_quantum = g['h018][15:0];
      o.w_thresh = g['h01C];
      o.disp_secure = g['h020][0];
      o.underrun_color = g['h024][29:0];
      o.bg_color[0] = g['h040][29:0];
      o.bg_color[1] = g['h044][29:0];
      o.be_mshr_max = g['h04C][7:0];
      for (int e = 0; e < 2; e++) begin
        bit [31:0] k0 = g['h050+'h10*e];
        bit [31:0] k1 = g['h054+'h10*e];
        bit [31:0] k2 = g['h058+'h10*e];
        o.sharp[e].k00 = k0[7:0];
        o.sharp[e].k01 = k0[15:8];
        o.sharp[e].k02 = k0[23:16];
        o.sharp[e].k10 = k0[31:24];
        o.sharp[e].k11 = k1[7:0];
        o.sharp[e].k12 = k1[15:8];
        o.sharp[e].k20 = k1[23:16];
        o.sharp[e].k21 = k1[31:24];
        o.sharp[e].k22 = k2[7:0];
        o.sharp[e].shift = k2[11:8];
        o.sharp[e].enable = k2[16];
      end
      for (int m = 0; m < 9; m++) begin
        bit [31:0] w = g['h070+4*(m/2)];
        o.yuv.coef[m] = (m % 2) ? w[31:16] : w[15:0];
      end
      o.yuv.y_offset = g['h084][9:0];
      o.yuv.c_offset = g['h084][25:16];
      o.yuv.site_x   = g['h088][0];
      o.yuv.site_y   = g['h088][1];
      return o;
    endfunction

    function owner_t exp_owner(int slot);
      owner_t o;
      o.valid = g['h048][4*slot+3];
      o.ctx   = g['h048][4*slot+:3];
      return o;
    endfunction

    function ctx_cfg_t exp_ctx(int x);
      ctx_cfg_t o = '0;
      o.open = c[x]['h000][0];
      o.weight = c[x]['h004][7:0];
      o.way_mask = c[x]['h004][15:8];
      o.be_class = c[x]['h004][16];
      o.sid = c[x]['h008][7:0];
      o.prot = c[x]['h008][10:8];
      o.secure = !c[x]['h008][9];
      o.rate = c[x]['h00C][15:0];
      o.depth = c[x]['h00C][31:16];
      o.out_cap = c[x]['h010][7:0];
      o.mshr_cap = c[x]['h010][15:8];
      o.fill = c[x]['h014];
      o.watchdog_us = c[x]['h018][15:0];
      return o;
    endfunction

    function ring_cfg_t exp_ring(int x);
      ring_cfg_t o = '0;
      o.base = {c[x]['h044][7:0], c[x]['h040]};
      o.size_log2 = c[x]['h048][3:0];
      o.prod = c[x]['h04C][15:0];
      return o;
    endfunction

    function pose_t exp_pose(int e, int k, int l);
      pose_t o;
      for (int i = 0; i < 9; i++) o.h[i] = pose_bank[e][k][l][i];
      o.x0 = pose_bank[e][k][l][9][11:0];
      o.y0 = pose_bank[e][k][l][9][27:16];
      o.x1 = pose_bank[e][k][l][10][11:0];
      o.y1 = pose_bank[e][k][l][10][27:16];
      return o;
    endfunction

    function bind_t exp_bind(int e, int k, int l);
      bind_t o;
      bit [31:0] w[BIND_WORDS];
      for (int i = 0; i < BIND_WORDS; i++) w[i] = bind_bank[e][k][l][i];
      o.enable = w[0][0];
      o.fmt = fmt_e'(w[0][3:1]);
      o.mesh_mode = w[0][4];
      o.protect = w[0][5];
      o.base = {w[2][7:0], w[1]};
      o.pitch = w[3][15:0];
      o.width = w[4][12:0];
      o.height = w[4][28:16];
      o.chroma_base = {w[6][7:0], w[5]};
      o.mesh_base = {w[8][7:0], w[7]};
      o.border = w[9];
      o.surface = bind_surface[e][k][l];
      return o;
    endfunction

    function bit exp_irq();
      return |(irq_status & g['h034][3:0]);
    endfunction

    function bit exp_ctx_irq(int x);
      return |(c_irq_status[x] & c[x]['h024][2:0]);
    endfunction

  endclass

endpackage
