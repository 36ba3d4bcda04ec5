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
