// Top-level testbench driver, register mirror and scoreboards

package slr_tb_env_pkg;

  import slr_reg_pkg::*;
  import slr_ref_types_pkg::*;
  import slr_tb_pkg::*;

  // C_CAP fields after reset, which ctx_open keeps unless a test asks
  localparam int CAP_RESET_OUT = 255;
  localparam int CAP_RESET_MSHR = 128;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [7:0]        owners;
    int              eye;
    int              reads;
    string           what;
  } range_t;

  // A slot that the texel cache completed as fill, with the frame of its
  // output that it belongs to.
  typedef struct {
    longint unsigned cycle;
    int              frame;
    bit              be;
    int              eye;
    int              x;
    int              y;
    int              layer;
    bit              plane;
    bit              group;
    int              quad;
    bit [2:0]        live_quads;
    int              ctx;
    int              owner;
  } release_t;

  // writeback destination with the model's protected flag of each pixel
  class wb_image_c;
    longint unsigned dst;
    int              pitch;
    int              width;
    int              height;
    int              fmt;
    bit              prot[];
  endclass

  // Module-level functions are inlined at every call by Verilator, so the driver
  // lives in a class, whose methods stay out of line and keep builds short.
  class slr_tb_env;

    // register mirror
    ref_eye_t        shadow_cfg[2];
    ref_eye_t        active_cfg[2];
    bit              disp_secure = 1'b0;
    bit              layout_sbs = 1'b0;
    bit [1:0]        eyes_on = 2'b00;
    bit              engine_on = 1'b0;
    int unsigned     slot_owner_reg = 0;
    int unsigned     underrun_color = 32'h2AB5_A5C7;
    int              ctx_sid[8];
    bit [2:0]        ctx_prot[8];
    bit              ctx_be[8];
    int              ctx_out_cap[8];
    bit              ctx_is_open[8];
    longint unsigned ring_base[8];
    int              ring_size_log2[8];
    int              ring_prod[8];

    // scoreboard state
    range_t      rd_ranges[$];
    range_t      wr_ranges[$];
    int          id_owner[16][$];
    int          ctx_outstanding[8];
    int          ctx_max_outstanding[8];
    int unsigned sb_errors = 0;
    int unsigned check_errors = 0;
    string target_misses[$];
    int unsigned checks_done = 0;
    int unsigned reads_seen = 0;
    int unsigned writes_seen = 0;
    int unsigned protected_checked = 0;
    wb_image_c   wb_images[$];
    int unsigned protected_writes_checked = 0;

    // released slots and what allows them
    int          ctx_rate[8];
    int          ctx_mshr_cap[8];
    string       stop_cause[8];
    release_t    releases[$];
    int unsigned released_display[8];
    int unsigned released_be[8];
    int unsigned release_errors = 0;

    // ---------------------------------------------------------------------------

    slr_apb_pkg::request_queue apb_queue;
    longint unsigned cycle = 0;

    function new(slr_apb_pkg::request_queue queue);
      apb_queue = queue;
      mirror_reset();
      scoreboard_reset();
    endfunction

    function void note(string msg);
      $display("[cycle %0d] %s", cycle, msg);
    endfunction

    function void sb_fail(string msg);
      sb_errors++;
      if (sb_errors <= 30) begin
        $display("ERROR scoreboard: %s", msg);
      end
    endfunction

    function void check_fail(string msg);
      check_errors++;
      $display("ERROR check: %s", msg);
    endfunction

    // A missed target is reported under its tag, so a known-failure entry
    // can excuse exactly that miss and no other failure of the test.
    function void target_miss(string tag, string msg);
      $display("MISS %s: %s", tag, msg);
      slr_tb_miss_pkg::add_tag(target_misses, tag);
    endfunction

    function logic [15:0] gaddr(logic [11:0] offset);
      return {4'h0, offset};
    endfunction

    function logic [15:0] caddr(int ctx, logic [11:0] offset);
      return 16'((ctx + 1) * 4096) | {4'h0, offset};
    endfunction

    function logic [15:0] pose_addr(int slot, logic [11:0] offset);
      return gaddr(G_POSE_BASE + 12'(slot) * G_POSE_STRIDE + offset);
    endfunction

    function logic [15:0] bind_addr(int ctx, int slot, logic [11:0] offset);
      return caddr(ctx, C_BIND_BASE + 12'(slot) * C_BIND_STRIDE + offset);
    endfunction

    // Secure contexts need a secure access, so the driver uses privileged secure
    // accesses unless a test asks otherwise. Writes are queued in the BFM, and
    // reads and flushes wait for every earlier write.
    function void reg_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [2:0] prot = APB_PRIV_SECURE,
                            input bit expect_err = 1'b0);
      apb_queue.post(1'b1, addr, data, 4'hF, prot, expect_err, 1'b0, 32'h0, 32'h0);
      if (!expect_err) begin
        mirror_ctx_write(addr, data);
      end
    endfunction

    // Follow the context registers that decide whether a released slot is allowed.
    function void mirror_ctx_write(input logic [15:0] addr, input logic [31:0] data);
      int ctx = int'(addr[15:12]) - 1;
      if (ctx < 0 || ctx > 7) begin
        return;
      end
      case (addr[11:0])
        C_RATE: ctx_rate[ctx] = int'(data[15:0]);
        C_CAP: begin
          ctx_out_cap[ctx] = int'(data[7:0]);
          ctx_mshr_cap[ctx] = int'(data[15:8]);
        end
        C_WATCHDOG: if (data[15:0] != 0) stop_cause[ctx] = "its watchdog";
        C_RESET: if (data[0]) stop_cause[ctx] = "a context reset";
        C_RING_SIZE: stop_cause[ctx] = "a descriptor ring";
        default: ;
      endcase
    endfunction

    function void mirror_reset();
      ref_eye_t cfg;
      cfg.width = 2160;
      cfg.height = 2160;
      cfg.bg = 0;
      cfg.w_thresh = 32'h0000_0100;
      for (int l = 0; l < 4; l++) begin
        cfg.layer[l].owner_valid = 1'b0;
        cfg.layer[l].owner_ctx = 0;
        cfg.layer[l].enable = 1'b0;
        cfg.layer[l].fmt = 0;
        cfg.layer[l].mesh_mode = 1'b0;
        cfg.layer[l].protect = 1'b0;
        cfg.layer[l].base = 0;
        cfg.layer[l].chroma_base = 0;
        cfg.layer[l].mesh_base = 0;
        cfg.layer[l].pitch = 0;
        cfg.layer[l].width = 0;
        cfg.layer[l].height = 0;
        cfg.layer[l].border = 0;
        for (int i = 0; i < 9; i++) begin
          cfg.layer[l].h[i] = 0;
        end
        cfg.layer[l].x0 = 0;
        cfg.layer[l].y0 = 0;
        cfg.layer[l].x1 = 0;
        cfg.layer[l].y1 = 0;
      end
      cfg.sharp_en = 1'b0;
      for (int i = 0; i < 9; i++) begin
        cfg.sharp_k[i] = (i == 4) ? 1 : 0;
        cfg.yuv_m[i] = 0;
      end
      cfg.sharp_shift = 0;
      cfg.yuv_y_offset = 0;
      cfg.yuv_c_offset = 0;
      cfg.site_x = 1'b0;
      cfg.site_y = 1'b0;
      for (int c = 0; c < 8; c++) begin
        cfg.ctx_halted[c] = 1'b0;
        cfg.ctx_fill[c] = 0;
        cfg.ctx_secure[c] = 1'b1;
        ctx_sid[c] = 0;
        ctx_prot[c] = 3'b000;
        ctx_be[c] = 1'b0;
        ctx_out_cap[c] = CAP_RESET_OUT;
        ctx_rate[c] = 0;
        ctx_mshr_cap[c] = CAP_RESET_MSHR;
        stop_cause[c] = "";
        ctx_is_open[c] = 1'b0;
        ring_base[c] = 0;
        ring_size_log2[c] = 0;
        ring_prod[c] = 0;
      end
      shadow_cfg[0] = cfg;
      shadow_cfg[1] = cfg;
      active_cfg[0] = cfg;
      active_cfg[1] = cfg;
      disp_secure = 1'b0;
      layout_sbs = 1'b0;
      eyes_on = 2'b00;
      engine_on = 1'b0;
      slot_owner_reg = 0;
    endfunction

    function void scoreboard_reset();
      for (int i = 0; i < 16; i++) begin
        id_owner[i].delete();
      end
      for (int c = 0; c < 8; c++) begin
        ctx_outstanding[c] = 0;
      end
    endfunction

    function void panel_setup(input int width, input int height, input bit sbs = 1'b0);
      reg_write(gaddr(G_PANEL_SIZE), (32'(height) << 16) | 32'(width));
      for (int e = 0; e < 2; e++) begin
        shadow_cfg[e].width = width;
        shadow_cfg[e].height = height;
        active_cfg[e].width = width;
        active_cfg[e].height = height;
      end
      layout_sbs = sbs;
      reg_write(gaddr(G_UNDERRUN_COLOR), underrun_color);
      note($sformatf("panel %0dx%0d, %s layout", width, height, sbs ? "side-by-side" : "two-panel"));
    endfunction

    function void bg_color(input eye_e eye, input int unsigned color);
      reg_write(gaddr(eye == LEFT ? G_BG_COLOR0 : G_BG_COLOR1), color);
      shadow_cfg[eye].bg = color;
      active_cfg[eye].bg = color;
    endfunction

    function void w_threshold(input int value);
      reg_write(gaddr(G_W_THRESH), value);
      for (int e = 0; e < 2; e++) begin
        shadow_cfg[e].w_thresh = value;
        active_cfg[e].w_thresh = value;
      end
    endfunction

    function void sharpen(input eye_e eye, input int k[9], input int shift, input bit enable);
      logic [31:0] k0;
      logic [31:0] k1;
      logic [31:0] k2;
      k0 = {8'(k[3]), 8'(k[2]), 8'(k[1]), 8'(k[0])};
      k1 = {8'(k[7]), 8'(k[6]), 8'(k[5]), 8'(k[4])};
      k2 = {15'h0, enable, 4'h0, 4'(shift), 8'(k[8])};
      reg_write(gaddr(eye == LEFT ? G_SHARP0_K0 : G_SHARP1_K0), k0);
      reg_write(gaddr(eye == LEFT ? G_SHARP0_K1 : G_SHARP1_K1), k1);
      reg_write(gaddr(eye == LEFT ? G_SHARP0_K2 : G_SHARP1_K2), k2);
      foreach (k[i]) begin
        shadow_cfg[eye].sharp_k[i] = k[i];
        active_cfg[eye].sharp_k[i] = k[i];
      end
      shadow_cfg[eye].sharp_shift = shift;
      active_cfg[eye].sharp_shift = shift;
      shadow_cfg[eye].sharp_en = enable;
      active_cfg[eye].sharp_en = enable;
    endfunction

    function void set_disp_secure(input bit secure);
      reg_write(gaddr(G_DISP_SECURE), 32'(secure), APB_PRIV_SECURE);
      disp_secure = secure;
    endfunction

    function void ctx_open(input int ctx, input int weight = 1, input bit [7:0] ways = 8'hFF,
                           input int rd_bytes_per_us = 0, input bit [7:0] sid = 8'h00,
                           input bit [2:0] prot = NONSECURE, input bit best_effort = 1'b0,
                           input int depth = 4096, input int out_cap = CAP_RESET_OUT,
                           input int mshr_cap = CAP_RESET_MSHR,
                           input int unsigned fill = 32'hFF00_0000, input int watchdog_us = 0,
                           input bit write_limits = 1'b1);
      reg_write(caddr(ctx, C_POLICY), {15'h0, best_effort, ways, 8'(weight)});
      reg_write(caddr(ctx, C_STREAM), {21'h0, prot, sid});

      // With write_limits clear, C_RATE and C_CAP keep the values they hold.
      if (write_limits) begin
        reg_write(caddr(ctx, C_RATE), {16'(depth), 16'(rd_bytes_per_us)});
        reg_write(caddr(ctx, C_CAP), {16'h0, 8'(mshr_cap), 8'(out_cap)});
        ctx_out_cap[ctx] = out_cap;
      end
      reg_write(caddr(ctx, C_FILL), fill);
      reg_write(caddr(ctx, C_WATCHDOG), 32'(watchdog_us));
      reg_write(caddr(ctx, C_CTRL), 32'h1);
      ctx_sid[ctx] = sid;
      ctx_prot[ctx] = prot;
      ctx_be[ctx] = best_effort;
      ctx_is_open[ctx] = 1'b1;
      for (int e = 0; e < 2; e++) begin
        shadow_cfg[e].ctx_fill[ctx] = fill;
        active_cfg[e].ctx_fill[ctx] = fill;
        shadow_cfg[e].ctx_secure[ctx] = !prot[1];
        active_cfg[e].ctx_secure[ctx] = !prot[1];
      end
      if (write_limits) begin
        note($sformatf("ctx_open %0d sid 0x%02h prot %03b ways %08b rate %0d", ctx, sid, prot,
                       ways, rd_bytes_per_us));
      end else begin
        note($sformatf("ctx_open %0d sid 0x%02h prot %03b ways %08b, C_RATE and C_CAP not written",
                       ctx, sid, prot, ways));
      end
    endfunction

    function void add_rd_range(longint unsigned lo, longint unsigned bytes, int ctx,
                               int eye, string what);
      range_t r;
      r.lo = lo;
      r.hi = lo + bytes - 1;
      r.owners = 8'h1 << ctx;
      r.eye = eye;
      r.reads = 0;
      r.what = what;
      rd_ranges.push_back(r);
    endfunction

    function void layer_bind(input int ctx, input eye_e eye, input int layer,
                             input tex_fmt_e fmt = RGBA8, input longint unsigned base = 0,
                             input int pitch = 0, input int w = 0, input int h = 0,
                             input longint unsigned mesh = 0, input warp_e warp = WARP_AUTO,
                             input longint unsigned chroma = 0, input int unsigned border = 0,
                             input bit protect = 1'b0, input bit enable = 1'b1,
                             input bit commit = 1'b1, input logic [2:0] apb_prot = APB_PRIV_SECURE,
                             input bit expect_err = 1'b0);
      int  slot = 4 * eye + layer;
      bit  mesh_mode = (warp == MESH) || (warp == WARP_AUTO && mesh != 0);
      logic [31:0] ctrl;

      // claim the slot in the owner table
      if (!expect_err) begin
        slot_owner_reg &= ~(32'hF << (4 * slot));
        slot_owner_reg |= (32'h8 | 32'(ctx)) << (4 * slot);
        reg_write(gaddr(G_SLOT_OWNER), slot_owner_reg);
      end

      // write the binding shadow
      ctrl = {26'h0, protect, mesh_mode, 3'(fmt), enable};
      reg_write(bind_addr(ctx, slot, B_BASE_LO), base[31:0] & 32'hFFFF_FFC0, apb_prot);
      reg_write(bind_addr(ctx, slot, B_BASE_HI), 32'(base[39:32]), apb_prot);
      reg_write(bind_addr(ctx, slot, B_PITCH), 32'(pitch) & 32'h0000_FFC0, apb_prot);
      reg_write(bind_addr(ctx, slot, B_SIZE), (32'(h) << 16) | 32'(w), apb_prot);
      reg_write(bind_addr(ctx, slot, B_CBASE_LO), chroma[31:0] & 32'hFFFF_FFC0, apb_prot);
      reg_write(bind_addr(ctx, slot, B_CBASE_HI), 32'(chroma[39:32]), apb_prot);
      reg_write(bind_addr(ctx, slot, B_MESH_LO), mesh[31:0] & 32'hFFFF_FFC0, apb_prot);
      reg_write(bind_addr(ctx, slot, B_MESH_HI), 32'(mesh[39:32]), apb_prot);
      reg_write(bind_addr(ctx, slot, B_BORDER), border, apb_prot);
      reg_write(bind_addr(ctx, slot, B_CTRL), ctrl, apb_prot, expect_err);
      if (expect_err) begin
        note($sformatf("layer_bind ctx %0d slot %0d refused as expected", ctx, slot));
        return;
      end

      shadow_cfg[eye].layer[layer].owner_valid = 1'b1;
      shadow_cfg[eye].layer[layer].owner_ctx = ctx;
      shadow_cfg[eye].layer[layer].enable = enable;
      shadow_cfg[eye].layer[layer].fmt = fmt;
      shadow_cfg[eye].layer[layer].mesh_mode = mesh_mode;
      shadow_cfg[eye].layer[layer].protect = protect;
      shadow_cfg[eye].layer[layer].base = base;
      shadow_cfg[eye].layer[layer].chroma_base = chroma;
      shadow_cfg[eye].layer[layer].mesh_base = mesh;
      shadow_cfg[eye].layer[layer].pitch = pitch;
      shadow_cfg[eye].layer[layer].width = w;
      shadow_cfg[eye].layer[layer].height = h;
      shadow_cfg[eye].layer[layer].border = border;

      // The owner table is not shadowed, so both copies see the new owner.
      active_cfg[eye].layer[layer].owner_valid = 1'b1;
      active_cfg[eye].layer[layer].owner_ctx = ctx;

      // register the surfaces for the stream checks
      add_rd_range(base, longint'(pitch) * (h + 1), ctx, eye, $sformatf("slot %0d texture", slot));
      if (fmt == YUV420) begin
        add_rd_range(chroma, longint'(pitch) * ((h + 1) / 2 + 1), ctx, eye,
                     $sformatf("slot %0d chroma", slot));
      end
      if (mesh_mode) begin
        add_rd_range(mesh, longint'(shadow_cfg[eye].width / 16 + 1) *
                     (shadow_cfg[eye].height / 16 + 1) * 32, ctx, eye,
                     $sformatf("slot %0d mesh", slot));
      end
      note($sformatf("layer_bind ctx %0d eye %0d layer %0d fmt %0d base 0x%010h %0dx%0d pitch %0d",
                     ctx, eye, layer, fmt, base, w, h, pitch));
      if (commit) begin
        bind_commit(ctx, eye);
      end
    endfunction

    function void bind_commit(input int ctx, input eye_e eye);
      reg_write(caddr(ctx, C_BIND_COMMIT), 32'h1 << eye);
      for (int l = 0; l < 4; l++) begin
        bit owner_valid = active_cfg[eye].layer[l].owner_valid;
        int owner_ctx = active_cfg[eye].layer[l].owner_ctx;
        int h[9] = active_cfg[eye].layer[l].h;
        int x0 = active_cfg[eye].layer[l].x0;
        int y0 = active_cfg[eye].layer[l].y0;
        int x1 = active_cfg[eye].layer[l].x1;
        int y1 = active_cfg[eye].layer[l].y1;
        active_cfg[eye].layer[l] = shadow_cfg[eye].layer[l];
        active_cfg[eye].layer[l].owner_valid = owner_valid;
        active_cfg[eye].layer[l].owner_ctx = owner_ctx;
        active_cfg[eye].layer[l].h = h;
        active_cfg[eye].layer[l].x0 = x0;
        active_cfg[eye].layer[l].y0 = y0;
        active_cfg[eye].layer[l].x1 = x1;
        active_cfg[eye].layer[l].y1 = y1;
      end
    endfunction

    // Write the shadow pose of one layer. The commit applies from the next
    // 16-line slice, never inside one. A negative x1 or y1 means the panel edge.
    function void pose_write(input eye_e eye, input hmat_t h, input int layer = 0,
                             input int x0 = 0, input int y0 = 0, input int x1 = -1,
                             input int y1 = -1, input bit commit = 1'b1);
      int slot = 4 * eye + layer;
      int rx1 = (x1 < 0) ? shadow_cfg[eye].width : x1;
      int ry1 = (y1 < 0) ? shadow_cfg[eye].height : y1;
      for (int i = 0; i < 9; i++) begin
        reg_write(pose_addr(slot, P_H0 + 12'(4 * i)), h[i]);
        shadow_cfg[eye].layer[layer].h[i] = h[i];
      end
      reg_write(pose_addr(slot, P_RECT0), ((32'(y0) & 32'hFFF) << 16) | (32'(x0) & 32'hFFF));
      reg_write(pose_addr(slot, P_RECT1), ((32'(ry1) & 32'hFFF) << 16) | (32'(rx1) & 32'hFFF));
      shadow_cfg[eye].layer[layer].x0 = x0;
      shadow_cfg[eye].layer[layer].y0 = y0;
      shadow_cfg[eye].layer[layer].x1 = rx1;
      shadow_cfg[eye].layer[layer].y1 = ry1;
      if (commit) begin
        pose_commit(eye);
      end
    endfunction

    function void pose_commit(input eye_e eye);
      reg_write(gaddr(G_POSE_COMMIT), 32'h1 << eye);
      pose_take(eye);
    endfunction

    function void pose_take(int eye);
      for (int l = 0; l < 4; l++) begin
        active_cfg[eye].layer[l].h = shadow_cfg[eye].layer[l].h;
        active_cfg[eye].layer[l].x0 = shadow_cfg[eye].layer[l].x0;
        active_cfg[eye].layer[l].y0 = shadow_cfg[eye].layer[l].y0;
        active_cfg[eye].layer[l].x1 = shadow_cfg[eye].layer[l].x1;
        active_cfg[eye].layer[l].y1 = shadow_cfg[eye].layer[l].y1;
      end
    endfunction

    function void ring_setup(input int ctx, input longint unsigned base, input int size_log2);
      reg_write(caddr(ctx, C_RING_BASE_LO), base[31:0] & 32'hFFFF_FFC0);
      reg_write(caddr(ctx, C_RING_BASE_HI), 32'(base[39:32]));
      reg_write(caddr(ctx, C_RING_SIZE), 32'(size_log2));
      ring_base[ctx] = base;
      ring_size_log2[ctx] = size_log2;
      add_rd_range(base, 64 << size_log2, ctx, -1, $sformatf("ring of ctx %0d", ctx));
    endfunction

    // Place a descriptor in the ring and ring the doorbell.
    function void job_submit(input int ctx, input int kind = WRITEBACK,
                             input longint unsigned dst = 0, input scale_e scale = FULL,
                             input eye_e eye = LEFT, input tex_fmt_e fmt = RGBA8,
                             input int pitch = 0, input int tag = 0, input bit doorbell = 1'b1);
      longint unsigned entry;
      int dst_w = shadow_cfg[eye].width >> scale;
      int dst_h = shadow_cfg[eye].height >> scale;
      int dst_pitch = (pitch != 0) ? pitch : ((4 * dst_w + 63) / 64) * 64;
      range_t r;

      entry = ring_base[ctx] + 64 * (ring_prod[ctx] % (1 << ring_size_log2[ctx]));
      slr_tb_mem_pkg::write32(entry + 0, (32'(tag) << 16) | (32'(fmt) << 12) | (32'(scale) << 10) |
                                         (32'(eye) << 8) | 32'(kind));
      slr_tb_mem_pkg::write32(entry + 4, dst[31:0]);
      slr_tb_mem_pkg::write32(entry + 8, 32'(dst[39:32]));
      slr_tb_mem_pkg::write32(entry + 12, 32'(dst_pitch));
      for (int w = 4; w < 16; w++) begin
        slr_tb_mem_pkg::write32(entry + 4 * w, 0);
      end

      // the job reads the eye's surfaces as its own context
      foreach (rd_ranges[i]) begin
        if (rd_ranges[i].eye == eye) begin
          rd_ranges[i].owners |= 8'h1 << ctx;
        end
      end
      r.lo = dst;
      r.hi = dst + longint'(dst_pitch) * dst_h - 1;
      r.owners = 8'h1 << ctx;
      r.eye = eye;
      r.reads = 0;
      r.what = $sformatf("writeback of ctx %0d", ctx);
      wr_ranges.push_back(r);

      ring_prod[ctx] = (ring_prod[ctx] + 1) & 16'hFFFF;
      if (doorbell) begin
        reg_write(caddr(ctx, C_RING_PROD), 32'(ring_prod[ctx]));
      end
      note($sformatf("job_submit ctx %0d kind %0d eye %0d scale %0d dst 0x%010h pitch %0d", ctx, kind,
                     eye, scale, dst, dst_pitch));
    endfunction

    function void engine_start(input bit [1:0] eyes);
      eyes_on = eyes;
      reg_write(gaddr(G_CTRL), {28'h0, layout_sbs, eyes, 1'b1});
      engine_on = 1'b1;
      note($sformatf("engine on, eyes %02b", eyes));
    endfunction

    function bit [1:0] bound_eyes();
      bit [1:0] eyes = 2'b00;
      for (int e = 0; e < 2; e++) begin
        for (int l = 0; l < 4; l++) begin
          if (active_cfg[e].layer[l].owner_valid) begin
            eyes[e] = 1'b1;
          end
        end
      end
      return eyes == 2'b00 ? 2'b01 : eyes;
    endfunction

    function void render(input int eye, input ref_eye_t cfg, output int unsigned pix[],
                         output bit prot[]);
      slr_ref_pkg::render_eye(cfg, pix, prot);
      if (pix.size() != cfg.width * cfg.height || prot.size() != cfg.width * cfg.height) begin
        check_fail($sformatf("model returned %0d pixels and %0d flags for a %0dx%0d frame",
                             pix.size(), prot.size(), cfg.width, cfg.height));
      end
    endfunction

    // Compare one captured frame with an expected frame. A beat whose two
    // pixels both carry the underrun colour is counted as fill and skipped,
    // because the underrun checks account for it. Protected pixels must be
    // black on a non-secure display whatever the tolerance.
    function int compare_frame(input int eye, input int index, input int unsigned seen[],
                               input int unsigned exp_pix[], input bit exp_prot[],
                               input int tol_lsb, input int row_lo = 0, input int row_hi = -1,
                               input bit quiet = 1'b0, input bit fill_allowed = 1'b0,
                               input string fill_tag = "");
      int width = active_cfg[eye].width;
      int height = active_cfg[eye].height;
      int mismatches = 0;
      int leaks = 0;
      int max_diff = 0;
      int protected_count = 0;
      int fill_beats = 0;

      if (row_hi < 0) begin
        row_hi = height;
      end
      if (seen.size() != width * height) begin
        if (!quiet) begin
          check_fail($sformatf("eye %0d frame %0d not captured (%0d pixels)", eye, index,
                               seen.size()));
        end
        return -1;
      end
      if (exp_pix.size() != width * height || exp_prot.size() != width * height) begin
        if (!quiet) begin
          check_fail($sformatf("eye %0d expected frame has the wrong size", eye));
        end
        return -1;
      end

      for (int y = row_lo; y < row_hi; y++) begin
        for (int x = 0; x < width; x++) begin
          int i = y * width + x;
          int unsigned expected = (exp_prot[i] && !disp_secure) ? 0 : exp_pix[i];
          int diff = 0;
          if (x % 2 == 0 && seen[i] == underrun_color && seen[i + 1] == underrun_color &&
              !(expected == underrun_color)) begin
            fill_beats++;
            x++;
            continue;
          end
          for (int c = 0; c < 3; c++) begin
            int d = abs_int(chan(seen[i], c) - chan(expected, c));
            if (d > diff) begin
              diff = d;
            end
          end
          if (diff > max_diff) begin
            max_diff = diff;
          end
          if (exp_prot[i] && !disp_secure) begin
            protected_count++;
            if (seen[i] != 0) begin
              leaks++;
              if (!quiet && leaks <= 5) begin
                $display("ERROR protected: eye %0d frame %0d pixel (%0d,%0d) sent 0x%08h on a non-secure display",
                         eye, index, x, y, seen[i]);
              end
            end
          end
          if (diff > tol_lsb) begin
            mismatches++;
            if (!quiet && mismatches <= 10) begin
              $display("  mismatch eye %0d frame %0d (%0d,%0d): expected r%0d g%0d b%0d seen r%0d g%0d b%0d%s",
                       eye, index, x, y, chan(expected, 0), chan(expected, 1), chan(expected, 2),
                       chan(seen[i], 0), chan(seen[i], 1), chan(seen[i], 2),
                       exp_prot[i] ? " protected" : "");
            end
          end
        end
      end

      if (!quiet) begin
        checks_done++;
        protected_checked += protected_count;
        if (leaks != 0) begin
          sb_fail($sformatf("%0d protected pixels reached non-secure display %0d in frame %0d",
                            leaks, eye, index));
        end
        // a test may report the fill as a missed target under fill_tag
        if (fill_beats != 0 && !fill_allowed && fill_tag != "") begin
          target_miss(fill_tag, $sformatf("eye %0d frame %0d: %0d beats of underrun fill after the first frame",
                                          eye, index, fill_beats));
        end else if (fill_beats != 0 && !fill_allowed) begin
          check_fail($sformatf("eye %0d frame %0d: %0d beats of underrun fill after the first frame",
                               eye, index, fill_beats));
        end
        if (mismatches != 0) begin
          check_fail($sformatf("eye %0d frame %0d rows %0d to %0d: %0d pixels beyond %0d LSB (max %0d)",
                               eye, index, row_lo, row_hi - 1, mismatches, tol_lsb, max_diff));
        end else begin
          note($sformatf("eye %0d frame %0d matches the model within %0d LSB (max %0d, %0d protected, %0d fill beats)",
                         eye, index, tol_lsb, max_diff, protected_count, fill_beats));
        end
      end
      return (mismatches + leaks != 0) ? mismatches + leaks : (fill_beats != 0 ? -2 : 0);
    endfunction

    // Compare a writeback image with the model at scale 1, which equals the
    // display frame when sharpen is off.
    function void check_writeback(input eye_e eye, input longint unsigned dst, input int pitch,
                                  input tex_fmt_e fmt, input int guard_word = 0);
      int unsigned exp_pix[];
      bit exp_prot[];
      int width = active_cfg[eye].width;
      int height = active_cfg[eye].height;
      int mismatches = 0;
      int guard_errors = 0;

      if (active_cfg[eye].sharp_en) begin
        check_fail("check_writeback needs sharpen off");
        return;
      end
      render(eye, active_cfg[eye], exp_pix, exp_prot);
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          int unsigned seen = slr_tb_mem_pkg::read32(dst + y * pitch + 4 * x);
          int unsigned p = exp_pix[y * width + x];
          int unsigned expected;
          if (fmt == RGBA8) begin
            expected = 32'hFF00_0000 | ((p >> 22 & 8'hFF) << 16) | ((p >> 12 & 8'hFF) << 8) |
                       (p >> 2 & 8'hFF);
          end else begin
            expected = 32'hC000_0000 | p;
          end
          if (seen != expected) begin
            mismatches++;
            if (mismatches <= 10) begin
              $display("  writeback mismatch (%0d,%0d): expected 0x%08h seen 0x%08h", x, y,
                       expected, seen);
            end
          end
        end
        for (int x = width; x < pitch / 4; x++) begin
          if (slr_tb_mem_pkg::read32(dst + y * pitch + 4 * x) != guard_word) begin
            guard_errors++;
          end
        end
      end
      checks_done++;
      if (mismatches != 0) begin
        check_fail($sformatf("writeback of eye %0d: %0d pixels differ from the model", eye,
                             mismatches));
      end else begin
        note($sformatf("writeback of eye %0d matches the model", eye));
      end
      if (guard_errors != 0) begin
        check_fail($sformatf("writeback wrote %0d words past the image width", guard_errors));
      end
    endfunction

    // Fill a layer texture. Style 0 is opaque noise, 1 translucent premultiplied
    // noise, 2 an opaque gradient with a grid, 3 translucent noise with blocks of
    // zero-alpha texels that still carry colour.
    function void fill_texture(tex_fmt_e fmt, longint unsigned base, int pitch, int w, int h,
                               int style);
      for (int j = 0; j < h; j++) begin
        for (int i = 0; i < w; i++) begin
          int unsigned word;
          int a;
          int r;
          int g;
          int b;
          int amax = (fmt == RGBA8) ? 255 : 3;
          int cmax = (fmt == RGBA8) ? 255 : 1023;
          case (style)
            0: begin
              a = amax;
              r = $urandom_range(cmax);
              g = $urandom_range(cmax);
              b = $urandom_range(cmax);
            end
            2: begin
              a = amax;
              r = (i * cmax) / (w > 1 ? w - 1 : 1);
              g = (j * cmax) / (h > 1 ? h - 1 : 1);
              b = ((i % 8) == 0 || (j % 8) == 0) ? cmax : cmax / 4;
            end
            default: begin
              int alpha10;
              a = $urandom_range(amax);
              if (style == 3 && ((i / 4) % 3) == 1 && ((j / 4) % 3) == 1) begin
                a = 0;
              end
              alpha10 = (fmt == RGBA8) ? a : a * 341;
              if (fmt == RGBA8) begin
                r = $urandom_range(alpha10);
                g = $urandom_range(alpha10);
                b = $urandom_range(alpha10);
              end else begin
                r = $urandom_range(alpha10);
                g = $urandom_range(alpha10);
                b = $urandom_range(alpha10);
              end
              if (style == 3 && a == 0) begin
                r = $urandom_range(cmax, 1);
                g = $urandom_range(cmax);
                b = $urandom_range(cmax);
              end
            end
          endcase
          if (fmt == RGBA8) begin
            word = (32'(a) << 24) | (32'(b) << 16) | (32'(g) << 8) | 32'(r);
          end else begin
            word = (32'(a) << 30) | (32'(b) << 20) | (32'(g) << 10) | 32'(r);
          end
          slr_tb_mem_pkg::write32(base + longint'(j) * pitch + 4 * i, word);
        end
      end
    endfunction

    function int find_range(ref range_t ranges[$], input longint unsigned lo,
                            input longint unsigned hi);
      foreach (ranges[i]) begin
        if (lo >= ranges[i].lo && hi <= ranges[i].hi) begin
          return i;
        end
      end
      return -1;
    endfunction

    function void sb_read_issue(longint unsigned addr, int len, int id, int user, int prot);
      longint unsigned hi = addr + (longint'(len) + 1) * 32 - 1;
      int r = find_range(rd_ranges, addr, hi);
      int owner = -1;

      reads_seen++;
      if (r < 0) begin
        sb_fail($sformatf("read 0x%010h len %0d lies in no configured surface, mesh or ring", addr,
                          len));
        owner = (id < 8) ? id : 0;
      end else begin
        rd_ranges[r].reads++;
        for (int c = 0; c < 8; c++) begin
          if (rd_ranges[r].owners[c] && ctx_sid[c] == user && int'(ctx_prot[c]) == prot) begin
            owner = c;
          end
        end
        if (owner < 0) begin
          sb_fail($sformatf("read 0x%010h of %s carries ARUSER 0x%02h ARPROT %03b, owners %08b expect %s",
                            addr, rd_ranges[r].what, user, prot[2:0], rd_ranges[r].owners,
                            owner_streams(rd_ranges[r].owners)));
          owner = (id < 8) ? id : 0;
        end
      end

      // ID rules
      if (id < 8 && id != owner) begin
        sb_fail($sformatf("read 0x%010h of ctx %0d on ID %0d, which is reserved for ctx %0d", addr,
                          owner, id, id));
      end
      if (id >= 8 && ctx_be[owner]) begin
        sb_fail($sformatf("read 0x%010h of best-effort ctx %0d on lendable ID %0d", addr, owner, id));
      end
      if (id_owner[id].size() != 0 && id_owner[id][0] != owner) begin
        sb_fail($sformatf("ID %0d carries reads of ctx %0d and ctx %0d at once", id, id_owner[id][0],
                          owner));
      end
      id_owner[id].push_back(owner);

      // outstanding cap, none at 255
      ctx_outstanding[owner]++;
      if (ctx_outstanding[owner] > ctx_max_outstanding[owner]) begin
        ctx_max_outstanding[owner] = ctx_outstanding[owner];
      end
      if (ctx_out_cap[owner] != 255 && ctx_outstanding[owner] > ctx_out_cap[owner]) begin
        sb_fail($sformatf("ctx %0d has %0d reads outstanding, cap %0d", owner,
                          ctx_outstanding[owner], ctx_out_cap[owner]));
      end
    endfunction

    function string owner_streams(bit [7:0] owners);
      string s = "";
      for (int c = 0; c < 8; c++) begin
        if (owners[c]) begin
          s = {s, $sformatf("[ctx %0d: 0x%02h %03b]", c, ctx_sid[c], ctx_prot[c])};
        end
      end
      return s;
    endfunction

    function void sb_read_done(int id);
      int owner;
      if (id_owner[id].size() == 0) begin
        sb_fail($sformatf("read response on ID %0d with no read outstanding", id));
        return;
      end
      owner = id_owner[id].pop_front();
      ctx_outstanding[owner]--;
    endfunction

    function void sb_write_issue(longint unsigned addr, int user, int prot);
      int r = find_range(wr_ranges, addr, addr + 63);
      bit ok = 1'b0;
      writes_seen++;
      if (r < 0) begin
        sb_fail($sformatf("write 0x%010h lies in no writeback destination", addr));
        return;
      end
      for (int c = 0; c < 8; c++) begin
        if (wr_ranges[r].owners[c] && ctx_sid[c] == user && int'(ctx_prot[c]) == prot) begin
          ok = 1'b1;
        end
      end
      if (!ok) begin
        sb_fail($sformatf("write 0x%010h carries AWUSER 0x%02h AWPROT %03b, expect %s", addr, user,
                          prot[2:0], owner_streams(wr_ranges[r].owners)));
      end
    endfunction

    function void render_wb(input ref_eye_t cfg, input int scale, input int fmt, input int ctx,
                            output int unsigned words[], output bit prot[]);
      slr_ref_pkg::render_writeback(cfg, scale, fmt, ctx, words, prot);
    endfunction

    // Compare a writeback image at any scale with the model, and the guard words
    // between its rows and in the row after it. Returns the pixels that differ.
    function int check_wb_image(input string what, input ref_eye_t cfg, input int scale,
                                input int fmt, input int ctx, input longint unsigned dst,
                                input int pitch, input int unsigned guard_word);
      int unsigned expected[];
      bit prot[];
      int width = cfg.width >> scale;
      int height = cfg.height >> scale;
      int mismatches = 0;
      int guard_errors = 0;

      render_wb(cfg, scale, fmt, ctx, expected, prot);
      for (int y = 0; y <= height; y++) begin
        for (int x = 0; x < pitch / 4; x++) begin
          int unsigned seen = slr_tb_mem_pkg::read32(dst + longint'(y) * pitch + 4 * x);
          if (y == height || x >= width) begin
            if (seen != guard_word) begin
              guard_errors++;
            end
          end else if (seen != expected[y*width+x]) begin
            mismatches++;
            if (mismatches <= 8) begin
              $display("  %s mismatch (%0d,%0d): expected 0x%08h seen 0x%08h%s", what, x, y,
                       expected[y*width+x], seen, prot[y*width+x] ? " protected" : "");
            end
          end
        end
      end
      checks_done++;
      if (mismatches != 0) begin
        check_fail($sformatf("%s: %0d of %0d pixels differ from the model", what, mismatches,
                             width * height));
      end else begin
        note($sformatf("%s: %0dx%0d image matches the model", what, width, height));
      end
      if (guard_errors != 0) begin
        check_fail($sformatf("%s: %0d guard words outside the image were written", what,
                             guard_errors));
      end
      return mismatches + guard_errors;
    endfunction

    // Matrix, offsets and siting of YUV layers, both eyes
    function void yuv_setup(input int m[9], input int y_offset, input int c_offset,
                            input bit site_x, input bit site_y);
      for (int i = 0; i < 5; i++) begin
        int unsigned high = (i < 4) ? 32'(m[2*i+1]) << 16 : 0;
        reg_write(gaddr(G_YUV_M01 + 12'(4 * i)), high | (32'(m[2*i]) & 32'hFFFF));
      end
      reg_write(gaddr(G_YUV_OFFSET), ((32'(c_offset) & 32'h3FF) << 16) | (32'(y_offset) & 32'h3FF));
      reg_write(gaddr(G_YUV_SITING), {30'h0, site_y, site_x});
      for (int e = 0; e < 2; e++) begin
        shadow_cfg[e].yuv_m = m;
        active_cfg[e].yuv_m = m;
        shadow_cfg[e].yuv_y_offset = y_offset;
        active_cfg[e].yuv_y_offset = y_offset;
        shadow_cfg[e].yuv_c_offset = c_offset;
        active_cfg[e].yuv_c_offset = c_offset;
        shadow_cfg[e].site_x = site_x;
        active_cfg[e].site_x = site_x;
        shadow_cfg[e].site_y = site_y;
        active_cfg[e].site_y = site_y;
      end
      note($sformatf("yuv matrix %0d %0d %0d / %0d %0d %0d / %0d %0d %0d, offsets %0d %0d, siting %0d %0d",
                     m[0], m[1], m[2], m[3], m[4], m[5], m[6], m[7], m[8], y_offset, c_offset,
                     site_x, site_y));
    endfunction

    // Register a writeback image for the write-port protection check.
    function void wb_watch(input longint unsigned dst, input int pitch, input int width,
                           input int height, input int fmt, input bit prot[]);
      wb_image_c image = new();
      image.dst = dst;
      image.pitch = pitch;
      image.width = width;
      image.height = height;
      image.fmt = fmt;
      image.prot = prot;
      wb_images.push_back(image);
    endfunction

    // A non-secure write must carry black wherever the model marks a pixel protected.
    function void sb_write_beat(longint unsigned addr, logic [255:0] data, logic [31:0] strb,
                                int prot);
      if (prot[1] == 1'b0) begin
        return;
      end
      for (int w = 0; w < 8; w++) begin
        longint unsigned word_addr = addr + 4 * w;
        if (strb[4*w+:4] == 4'h0) begin
          continue;
        end
        foreach (wb_images[i]) begin
          wb_image_c image = wb_images[i];
          longint unsigned offset;
          int x;
          int y;
          logic [31:0] word;
          if (word_addr < image.dst) begin
            continue;
          end
          offset = word_addr - image.dst;
          y = int'(offset / image.pitch);
          x = int'((offset % image.pitch) / 4);
          if (y >= image.height || x >= image.width) begin
            continue;
          end
          if (!image.prot[y*image.width+x]) begin
            continue;
          end
          protected_writes_checked++;
          word = data[32*w+:32];
          if ((image.fmt == 1) ? (word[29:0] != 30'h0) : (word[23:0] != 24'h0)) begin
            sb_fail($sformatf("protected pixel (%0d,%0d) written as 0x%08h to non-secure 0x%010h",
                              x, y, word, word_addr));
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // released slots

    function bit limit_programmed(input int ctx);
      return ctx_rate[ctx] != 0 || ctx_out_cap[ctx] < CAP_RESET_OUT ||
             ctx_mshr_cap[ctx] < CAP_RESET_MSHR;
    endfunction

    function string limit_text(input int ctx);
      return $sformatf("RATE %0d, OUT_CAP %0d, MSHR_CAP %0d", ctx_rate[ctx], ctx_out_cap[ctx],
                       ctx_mshr_cap[ctx]);
    endfunction

    // A read answered with an error can halt its context.
    function void note_read_error(input int id);
      if (id_owner[id].size() != 0) begin
        stop_cause[id_owner[id][0]] = "an error response";
      end
    endfunction

    // Record a released slot and check it against the rule. stopped holds
    // the contexts that the cache has just seen halted or resetting, which
    // count only when the testbench gave them a cause to stop. A writeback
    // slot may be released only for a stop of its own context or of the
    // layer's owner. staged_gap (the cycles since the context's previous slot
    // left) is reported with a break.
    function void release_note(input release_t r, input bit [7:0] stopped,
                               input longint unsigned staged_gap);
      int ctx = r.be ? r.ctx : r.owner;
      bit halted = (stopped[ctx] && stop_cause[ctx] != "") ||
                   (r.be && stopped[r.owner] && stop_cause[r.owner] != "");
      string kind = "display";
      string place = "";
      string held = $sformatf("has no limit (%s)", limit_text(ctx));
      string stop = "is neither halted nor resetting";

      releases.push_back(r);
      if (r.be) begin
        released_be[ctx]++;
      end else begin
        released_display[ctx]++;
      end
      if (halted || (!r.be && limit_programmed(ctx))) begin
        return;
      end

      // The rule is an isolation requirement, so a break is reported under its own tag.
      release_errors++;
      slr_tb_miss_pkg::add_tag(target_misses, "release");
      if (release_errors <= 10) begin
        if (r.be) begin
          kind = "best-effort";
          held = $sformatf("is best-effort with its group %0d cycles after its previous slot",
                           staged_gap);
        end
        if (!r.group) begin
          place = $sformatf(" quad %0d", r.quad);
        end
        if (stopped[ctx]) begin
          stop = "was given no cause to halt";
        end
        $display("MISS release: %s slot of ctx %0d (owner %0d) eye %0d layer %0d plane %0d at (%0d,%0d)%s completed as fill at cycle %0d, but ctx %0d %s and %s",
                 kind, r.ctx, r.owner, r.eye, r.layer, r.plane, r.x, r.y, place, r.cycle, ctx,
                 held, stop);
      end
    endfunction

    // Forget the display releases of an eye's frames from first up to last.
    function void release_prune(input int eye, input int first, input int last);
      for (int i = releases.size() - 1; i >= 0; i--) begin
        if (releases[i].eye == eye && !releases[i].be && releases[i].frame >= first
            && releases[i].frame <= last) begin
          releases.delete(i);
        end
      end
    endfunction

    // Mask of released layers per pixel of one frame, and the slots it holds.
    function int release_mask(input int eye, input int frame, input int width, input int height,
                              output byte unsigned mask[]);
      int slots = 0;
      mask = new[width * height];
      foreach (releases[i]) begin
        release_t r = releases[i];
        if (r.be || r.eye != eye || r.frame != frame) begin
          continue;
        end
        slots++;
        for (int q = 0; q < 3; q++) begin
          if (r.group ? !r.live_quads[q] : (q != r.quad)) begin
            continue;
          end
          for (int dy = 0; dy < 2; dy++) begin
            for (int dx = 0; dx < 2; dx++) begin
              int px = r.x + 2 * q + dx;
              int py = r.y + dy;
              if (px < width && py < height) begin
                mask[py * width + px] |= 8'(1 << r.layer);
              end
            end
          end
        end
      end
      return slots;
    endfunction

    // Model of one frame of an eye with its recorded releases, and with the
    // rows flagged in skipped left out of the sharpen windows.
    function int render_frame_skip(input int eye, input int frame, input ref_eye_t cfg,
                                   input bit skipped[], output int unsigned pix[],
                                   output bit prot[]);
      byte unsigned mask[];
      int slots = release_mask(eye, frame, cfg.width, cfg.height, mask);
      if (slots == 0) begin
        mask.delete();
      end
      slr_ref_pkg::render_eye_released(cfg, skipped, mask, pix, prot);
      if (pix.size() != cfg.width * cfg.height || prot.size() != cfg.width * cfg.height) begin
        check_fail($sformatf("model returned %0d pixels and %0d flags for a %0dx%0d frame",
                             pix.size(), prot.size(), cfg.width, cfg.height));
      end
      return slots;
    endfunction

    // One composited pixel with released layers, before the sharpen.
    function void compose_released(input ref_eye_t cfg, input int x, input int y,
                                   input bit [3:0] released, output int d[3], output bit prot);
      slr_ref_pkg::compose_pixel_released(cfg, x, y, 2 * x + 1, 2 * y + 1, 1'b0, released, d,
                                          prot);
    endfunction

    function int render_frame(input int eye, input int frame, input ref_eye_t cfg,
                              output int unsigned pix[], output bit prot[]);
      bit no_skip[];
      return render_frame_skip(eye, frame, cfg, no_skip, pix, prot);
    endfunction

    function void release_summary();
      for (int c = 0; c < 8; c++) begin
        if (released_display[c] != 0 || released_be[c] != 0) begin
          note($sformatf("ctx %0d: %0d display and %0d best-effort slots released",
                         c, released_display[c], released_be[c]));
        end
      end
      if (release_errors != 0) begin
        $display("MISS release: %0d released slots broke the release rule", release_errors);
      end
    endfunction

  endclass

endpackage
