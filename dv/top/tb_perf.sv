// Sylvite-LSR measurement and fault-containment testbench

module tb_perf;
  import slr_pkg::*;
  import slr_reg_pkg::*;
  import slr_ref_types_pkg::*;
  import slr_tb_pkg::*;
  import slr_tb_env_pkg::*;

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
    .i_follow        (env.layout_sbs),
    .i_follow_ready  (disp_tready[0])
  );

  // ---------------------------------------------------------------------------
  // monitors

  // follow every read, response and write at the ports
  always @(posedge clk) begin
    if (rst_n && mem_rst_n) begin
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


  // ---------------------------------------------------------------------------
  // slice latency probe

  localparam int LATENCY_TARGET = 300;

  typedef struct {
    int              eye;
    int              frame;
    int              y;
    longint unsigned issued;
  } slice_start_t;

  typedef struct {
    int eye;
    int frame;
    int y;
    int cycles;
  } slice_latency_t;

  bit             latency_on = 1'b0;
  int             slice_frame[2] = '{-1, -1};
  slice_start_t   slice_pending[2][$];
  slice_latency_t slice_results[$];

  int dbg = 0;
  always @(posedge clk) begin
    if (rst_n && dbg < 60) begin
      if (u_dut.slot_valid && u_dut.slot_ready && u_dut.slot.x == '0) begin
        dbg++;
        $display("DBG slot %p", u_dut.slot);
      end
      if (u_dut.rows_valid[0] && u_dut.rows_ready[0] && u_dut.rows[0].x == '0) begin
        dbg++;
        $display("DBG rows0 x %0d y %0d rv %b", u_dut.rows[0].x, u_dut.rows[0].y, u_dut.rows[0].row_valid);
      end
      if (u_dut.rows_valid[1] && u_dut.rows_ready[1] && u_dut.rows[1].x == '0) begin
        dbg++;
        $display("DBG rows1 x %0d y %0d rv %b", u_dut.rows[1].x, u_dut.rows[1].y, u_dut.rows[1].row_valid);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && latency_on) begin

      // slice start at the walker output
      if (u_dut.slot_valid && u_dut.slot_ready && u_dut.slot.first && !u_dut.slot.be &&
          u_dut.slot.x == '0 && u_dut.slot.y[3:0] == 4'd0) begin
        slice_start_t start;
        int eye = int'(u_dut.slot.eye);
        if (u_dut.slot.y == '0) begin
          slice_frame[eye]++;
        end
        start.eye = eye;
        start.frame = slice_frame[eye];
        start.y = int'(u_dut.slot.y);
        start.issued = cycle;
        slice_pending[eye].push_back(start);
      end

      // first pixel of the slice toward the line FIFO
      for (int e = 0; e < NUM_EYES; e++) begin
        if (u_dut.rows_valid[e] && u_dut.rows_ready[e] && u_dut.rows[e].x == '0 &&
            u_dut.rows[e].row_valid[1] && u_dut.rows[e].y[3:0] == 4'd0) begin
          int y = int'(u_dut.rows[e].y);
          if (slice_pending[e].size() == 0) begin
            env.check_fail($sformatf("eye %0d row %0d left sharpen with no slice start seen", e, y));
          end else if (slice_pending[e][0].y != y) begin
            env.check_fail($sformatf("eye %0d row %0d left sharpen while slice %0d was pending", e,
                                     y, slice_pending[e][0].y));
          end else begin
            slice_start_t start = slice_pending[e].pop_front();
            slice_latency_t result;
            result.eye = e;
            result.frame = start.frame;
            result.y = y;
            result.cycles = int'(cycle - start.issued);
            slice_results.push_back(result);
            note($sformatf("slice eye %0d frame %0d y %0d: first pixel %0d cycles after its first slot",
                           e, result.frame, y, result.cycles));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // read traffic counters

  bit              bytes_on = 1'b0;
  longint unsigned r_bytes = 0;
  longint unsigned ar_bytes = 0;

  always @(posedge clk) begin
    if (rst_n && bytes_on) begin
      if (rvalid && rready) begin
        r_bytes += AXI_DATA_W / 8;
      end
      if (arvalid && arready) begin
        ar_bytes += (longint'(arlen) + 1) * (AXI_DATA_W / 8);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // helpers

  localparam longint unsigned TEX0 = 40'h80_0000_0000;
  localparam longint unsigned TEX1 = 40'h80_1000_0000;
  localparam longint unsigned TEX2 = 40'h80_2000_0000;

  task automatic wait_frames(input int eye, input int count);
    while (frames_of(eye) < count) begin
      @(posedge clk);
    end
  endtask

  function automatic int fill_beats_of(input int unsigned pix[], input int width);
    int count = 0;
    for (int i = 0; i + 1 < pix.size(); i += 2) begin
      if (pix[i] == env.underrun_color && pix[i + 1] == env.underrun_color) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // first-pixel latency, warm eye 0 beside an eye 1 that misses

  task automatic test_latency();
    hmat_t h;
    int unsigned exp_pix[2][];
    bit exp_prot[2][];
    int unsigned reads_frame[2][$];
    int unsigned last_reads[2];
    int worst = -1;
    int worst_other = -1;
    int measured = 0;
    localparam int FRAMES = 4;
    localparam bit [7:0] SID0 = 8'h10;
    localparam bit [7:0] SID1 = 8'h11;
    watchdog_cycles = 400_000;

    // warm eye 0 and thrashing eye 1
    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, 384, 96, 96, 0);
    env.fill_texture(RGBA8, TEX1, 768, 192, 192, 0);
    ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE), .out_cap(64));
    ctx_open(1, .ways(8'b0011_0000), .sid(SID1), .prot(NONSECURE), .out_cap(96), .mshr_cap(64));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(96), .h(96));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(768), .w(192),
               .h(192));
    make_homography(h, 5.0, 1.0, 32.0, 32.0, 48.0, 48.0);
    pose_write(.eye(LEFT), .h(h));

    // Eye 1 samples 128 x 128 texels (64 KB) through two ways (32 KB), so
    // least-recently-used replacement misses on every line in every frame.
    make_homography(h, -7.0, 2.0, 32.0, 32.0, 96.0, 96.0);
    pose_write(.eye(RIGHT), .h(h));

    // run with the probe armed
    latency_on = 1'b1;
    last_reads[0] = mem.reads_of_user[SID0];
    last_reads[1] = mem.reads_of_user[SID1];
    for (int f = 0; f < FRAMES; f++) begin
      run_frames(1, .hz(120));
      reads_frame[0].push_back(mem.reads_of_user[SID0] - last_reads[0]);
      reads_frame[1].push_back(mem.reads_of_user[SID1] - last_reads[1]);
      last_reads[0] = mem.reads_of_user[SID0];
      last_reads[1] = mem.reads_of_user[SID1];
      note($sformatf("frame %0d: reads of eye 0 %0d, of eye 1 %0d", f, reads_frame[0][f],
                     reads_frame[1][f]));
    end
    latency_on = 1'b0;

    // frames against the model
    for (int e = 0; e < 2; e++) begin
      env.render(e, env.active_cfg[e], exp_pix[e], exp_prot[e]);
      for (int f = 1; f < FRAMES; f++) begin
        void'(compare_frame(e, f, exp_pix[e], exp_prot[e], TOL));
      end
    end

    // the conditions of the measurement held
    for (int f = 2; f < FRAMES; f++) begin
      if (2 * reads_frame[1][f] < reads_frame[1][0]) begin
        env.check_fail($sformatf("eye 1 read %0d bursts in frame %0d against %0d cold, so its lines did not miss",
                                 reads_frame[1][f], f, reads_frame[1][0]));
      end
      if (reads_frame[0][f] != 0) begin
        note($sformatf("eye 0 still read %0d bursts in frame %0d", reads_frame[0][f], f));
      end
    end

    // worst case over the warm slices
    foreach (slice_results[i]) begin
      if (slice_results[i].frame >= 1 && slice_results[i].frame < FRAMES) begin
        if (slice_results[i].eye == 0) begin
          measured++;
          if (slice_results[i].cycles > worst) begin
            worst = slice_results[i].cycles;
          end
        end else if (slice_results[i].cycles > worst_other) begin
          worst_other = slice_results[i].cycles;
        end
      end
    end
    env.checks_done++;
    if (measured != (FRAMES - 1) * 64 / SLICE_LINES) begin
      env.check_fail($sformatf("%0d warm slices measured, expected %0d", measured,
                               (FRAMES - 1) * 64 / SLICE_LINES));
    end
    note($sformatf("eye 1 (missing lines) worst %0d cycles", worst_other));
    $display("first-pixel latency worst %0d cycles (target %0d)", worst, LATENCY_TARGET);
    if (worst > LATENCY_TARGET) begin
      env.check_fail($sformatf("first-pixel latency %0d cycles exceeds the target of %0d", worst,
                               LATENCY_TARGET));
    end
  endtask

  // ---------------------------------------------------------------------------
  // read bytes per output pixel on a full-width RGB10A2 layer

  task automatic test_bytes(input int angle);
    hmat_t h;
    int unsigned exp_pix[];
    bit exp_prot[];
    real per_pixel;
    real per_pixel_ar;
    longint unsigned pixels;
    localparam int WIDTH = 2160;
    localparam int HEIGHT = 48;
    localparam int TEX_SIZE = 2176;
    localparam int PITCH = 4 * TEX_SIZE;
    localparam int BAND_LO = 880;
    localparam int BAND_ROWS = 420;
    localparam int MEASURED_FRAMES = 3;
    watchdog_cycles = 1_500_000;

    // Only the band of texel rows that the rotated panel samples is filled,
    // which keeps the sparse memory small. Both the design and the model read
    // zero elsewhere.
    panel_setup(WIDTH, HEIGHT);
    env.bg_color(LEFT, pix_word(40, 80, 120));
    env.fill_texture(RGB10A2, TEX0 + longint'(BAND_LO) * PITCH, PITCH, TEX_SIZE, BAND_ROWS, 0);
    note("texture filled");
    ctx_open(0, .weight(1), .ways(8'hFF), .sid(8'h23), .prot(NONSECURE), .out_cap(128),
             .mshr_cap(128));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGB10A2), .base(TEX0), .pitch(PITCH),
               .w(TEX_SIZE), .h(TEX_SIZE), .border(32'hFF30_6090));
    make_homography(h, real'(angle), 1.0 / 1.3, WIDTH / 2.0, HEIGHT / 2.0, TEX_SIZE / 2.0,
                    TEX_SIZE / 2.0);
    pose_write(.eye(LEFT), .h(h));

    // 120 Hz line time of a 2250-pixel raster, vertical blanking of two lines
    sink_timing(173, 67, 3334);

    // count over the frames after the first
    run_frames(1);
    bytes_on = 1'b1;
    run_frames(MEASURED_FRAMES);
    bytes_on = 1'b0;
    pixels = longint'(MEASURED_FRAMES) * WIDTH * HEIGHT;
    per_pixel = real'(r_bytes) / real'(pixels);
    per_pixel_ar = real'(ar_bytes) / real'(pixels);
    note($sformatf("%0d read data bytes and %0d requested bytes over %0d output pixels", r_bytes,
                   ar_bytes, pixels));
    $display("read bytes per output pixel at %0d degrees: %0.2f", angle, per_pixel);
    note($sformatf("requested bytes per output pixel: %0.2f, texel footprint %0.2f", per_pixel_ar,
                   4.0 / (1.3 * 1.3)));
    if (r_bytes == 0) begin
      env.check_fail("no read data counted");
    end

    // the last two frames against the model
    note("rendering the model frame");
    env.render(0, env.active_cfg[0], exp_pix, exp_prot);
    void'(compare_frame(0, frames_of(0) - 2, exp_pix, exp_prot, TOL));
    void'(compare_frame(0, frames_of(0) - 1, exp_pix, exp_prot, TOL));
  endtask

  // ---------------------------------------------------------------------------
  // read DECERR halts one of two contexts sharing an eye

  task automatic test_decerr();
    hmat_t h;
    ref_eye_t cfg;
    int unsigned exp_pix[];
    bit exp_prot[];
    logic [31:0] data;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint unsigned fault_addr;
    int unsigned reads_after_halt;
    localparam bit [7:0] SID0 = 8'h40;
    localparam bit [7:0] SID1 = 8'h41;
    localparam int unsigned FILL1 = 32'hFF20_80C0;
    localparam int TEX1_PITCH = 256;
    localparam int TEX1_SIZE = 48;
    watchdog_cycles = 400_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(100, 0, 200));
    env.fill_texture(RGBA8, TEX0, 384, 80, 80, 0);
    env.fill_texture(RGBA8, TEX1, TEX1_PITCH, TEX1_SIZE, TEX1_SIZE, 1);
    slr_tb_mem_pkg::add_err_range(TEX1, TEX1 + longint'(TEX1_PITCH) * (TEX1_SIZE + 1) - 1,
                                  AXI_RESP_DECERR);
    ctx_open(0, .ways(8'b0000_1111), .sid(SID0), .prot(NONSECURE));
    ctx_open(1, .ways(8'b1111_0000), .sid(SID1), .prot(NONSECURE), .fill(FILL1));
    env.reg_write(env.caddr(0, C_IRQ_ENABLE), 32'h7);
    env.reg_write(env.caddr(1, C_IRQ_ENABLE), 32'h7);

    // full-panel layer of ctx 0 under a partial layer of ctx 1
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(384), .w(80), .h(80));
    layer_bind(1, .eye(LEFT), .layer(1), .fmt(RGBA8), .base(TEX1), .pitch(TEX1_PITCH),
               .w(TEX1_SIZE), .h(TEX1_SIZE), .border(32'h4020_1008));
    make_homography(h, 4.0, 1.0, 32.0, 32.0, 40.0, 40.0);
    pose_write(.eye(LEFT), .h(h), .layer(0));
    make_homography(h, -6.0, 0.9, 32.0, 32.0, 24.0, 24.0);
    pose_write(.eye(LEFT), .h(h), .layer(1), .x0(12), .y0(8), .x1(52), .y1(56));

    // first frame: the fault
    run_frames(1, .hz(120));

    // Clear the underrun record of the cold first frame in vertical blanking,
    // where no underrun can occur, and count from there.
    env.reg_write(env.gaddr(G_UNDERRUN_CNT0), 32'h0);
    env.reg_write(env.gaddr(G_IRQ_STATUS), 32'h3);
    apb_flush();
    underruns_before_reset[0] = sink0.underrun_beats;
    underruns_before_reset[1] = sink1.underrun_beats;
    note($sformatf("underrun beats of the cold first frame: %0d", underruns_before_reset[0]));

    // fault record of ctx 1
    note("fault record");
    apb.post_read_check(env.caddr(1, C_STATUS), 32'h3, 32'hF, APB_PRIV_SECURE, "ctx 1 C_STATUS");
    apb.post_read_check(env.caddr(1, C_FAULT_CODE), 32'(FAULT_RD_DECERR), 32'hF, APB_PRIV_SECURE,
                        "ctx 1 C_FAULT_CODE");
    apb.post_read_check(env.caddr(1, C_IRQ_STATUS), 32'h2, 32'h7, APB_PRIV_SECURE,
                        "ctx 1 C_IRQ_STATUS");
    apb.post_read_check(env.caddr(0, C_STATUS), 32'h1, 32'hF, APB_PRIV_SECURE, "ctx 0 C_STATUS");
    apb.post_read_check(env.caddr(0, C_FAULT_CODE), 32'h0, 32'hF, APB_PRIV_SECURE,
                        "ctx 0 C_FAULT_CODE");
    apb.post_read_check(env.caddr(0, C_IRQ_STATUS), 32'h0, 32'h7, APB_PRIV_SECURE,
                        "ctx 0 C_IRQ_STATUS");
    reg_read(env.caddr(1, C_FAULT_ADDR_LO), addr_lo);
    reg_read(env.caddr(1, C_FAULT_ADDR_HI), addr_hi);
    fault_addr = {addr_hi[7:0], addr_lo};
    env.checks_done++;
    note($sformatf("ctx 1 fault address 0x%010h", fault_addr));
    if (fault_addr < TEX1 || fault_addr >= TEX1 + longint'(TEX1_PITCH) * (TEX1_SIZE + 1)) begin
      env.check_fail($sformatf("ctx 1 fault address 0x%010h is outside its surface", fault_addr));
    end
    if (ctx_irq !== 8'b0000_0010) begin
      env.check_fail($sformatf("o_ctx_irq is %08b, expected only ctx 1", ctx_irq));
    end

    // three more frames with ctx 1 halted
    reads_after_halt = mem.reads_of_user[SID1];
    run_frames(3, .hz(120));
    env.checks_done++;
    if (mem.reads_of_user[SID1] != reads_after_halt) begin
      env.check_fail($sformatf("halted ctx 1 issued %0d reads", mem.reads_of_user[SID1] -
                               reads_after_halt));
    end
    note($sformatf("reads of ctx 0 %0d, of ctx 1 %0d in all", mem.reads_of_user[SID0],
                   mem.reads_of_user[SID1]));

    // every held frame shows ctx 1 in its fill colour
    cfg = env.active_cfg[0];
    cfg.ctx_halted[1] = 1'b1;
    env.render(0, cfg, exp_pix, exp_prot);
    for (int f = 0; f < 4; f++) begin
      void'(compare_frame(0, f, exp_pix, exp_prot, TOL));
    end

    // no underrun since the first frame
    reg_read(env.gaddr(G_UNDERRUN_CNT0), data);
    env.checks_done++;
    if (data != 0 || sink0.underrun_beats != underruns_before_reset[0]) begin
      env.check_fail($sformatf("UNDERRUN_CNT0 %0d and %0d fill beats after the first frame", data,
                               sink0.underrun_beats - underruns_before_reset[0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // sinks faster than the engine

  task automatic test_underrun();
    hmat_t h;
    int unsigned exp_pix[2][];
    bit exp_prot[2][];
    logic [31:0] irq_status;
    logic [31:0] count;
    localparam int FRAMES = 3;
    watchdog_cycles = 300_000;

    panel_setup(64, 64);
    env.bg_color(LEFT, pix_word(10, 20, 30));
    env.bg_color(RIGHT, pix_word(30, 20, 10));
    env.fill_texture(RGBA8, TEX0, 768, 192, 192, 0);
    env.fill_texture(RGBA8, TEX1, 768, 192, 192, 2);
    env.reg_write(env.gaddr(G_LEAD_TARGET), 32'd2);
    ctx_open(0, .ways(8'b0000_0011), .sid(8'h70), .prot(NONSECURE));
    ctx_open(1, .ways(8'b0000_1100), .sid(8'h71), .prot(NONSECURE));
    layer_bind(0, .eye(LEFT), .layer(0), .fmt(RGBA8), .base(TEX0), .pitch(768), .w(192), .h(192));
    layer_bind(1, .eye(RIGHT), .layer(0), .fmt(RGBA8), .base(TEX1), .pitch(768), .w(192),
               .h(192));
    make_homography(h, 9.0, 2.5, 32.0, 32.0, 96.0, 96.0);
    pose_write(.eye(LEFT), .h(h));
    make_homography(h, -9.0, 2.5, 32.0, 32.0, 96.0, 96.0);
    pose_write(.eye(RIGHT), .h(h));

    // One beat per cycle with almost no blanking asks for four pixels per
    // clock from both eyes of minified layers. Vertical blanking is long so the
    // counters are read while no underrun can occur.
    sink_timing(256, 4, 2000);
    run_frames(FRAMES);

    // counters, interrupt bits and fill beats agree
    reg_read(env.gaddr(G_IRQ_STATUS), irq_status);
    for (int e = 0; e < 2; e++) begin
      int fill_total = 0;
      int sink_beats = (e == 0) ? sink0.underrun_beats : sink1.underrun_beats;
      env.render(e, env.active_cfg[e], exp_pix[e], exp_prot[e]);
      for (int f = 0; f < FRAMES; f++) begin
        int unsigned seen[];
        int fills;
        bit got = (e == 0) ? sink0.get_frame(f, seen) : sink1.get_frame(f, seen);
        if (!got || seen.size() != 64 * 64) begin
          env.check_fail($sformatf("eye %0d frame %0d not held with 4096 pixels", e, f));
          continue;
        end
        fills = fill_beats_of(seen, 64);
        fill_total += fills;
        note($sformatf("eye %0d frame %0d: %0d fill beats", e, f, fills));
        if (seen[0] == env.underrun_color && seen[1] == env.underrun_color) begin
          env.check_fail($sformatf("eye %0d frame %0d starts with a fill beat", e, f));
        end
        void'(env.compare_frame(e, f, seen, exp_pix[e], exp_prot[e], TOL, 0, -1, 1'b0, 1'b1));
      end
      reg_read(env.gaddr(e == 0 ? G_UNDERRUN_CNT0 : G_UNDERRUN_CNT1), count);
      note($sformatf("output %0d: UNDERRUN_CNT %0d, sink counted %0d, %0d fill beats in the frames",
                     e, count, sink_beats, fill_total));
      env.checks_done++;
      if (fill_total == 0) begin
        env.check_fail($sformatf("output %0d never underran, so the fill path was not exercised", e));
      end
      if (count != fill_total || sink_beats != fill_total) begin
        env.check_fail($sformatf("output %0d: UNDERRUN_CNT %0d, sink %0d, fill beats %0d", e, count,
                                 sink_beats, fill_total));
      end
      if (!irq_status[e]) begin
        env.check_fail($sformatf("IRQ_STATUS.UNDERRUN%0d is clear after underruns", e));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // test selection

  initial begin
    env = new(apb.queue);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST given");
      $fatal(1, "no test");
    end
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    note($sformatf("test %s", test_name));

    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "top_latency": test_latency();
      "top_bytes_0deg": test_bytes(0);
      "top_bytes_10deg": test_bytes(10);
      "top_decerr": test_decerr();
      "top_underrun": test_underrun();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule
