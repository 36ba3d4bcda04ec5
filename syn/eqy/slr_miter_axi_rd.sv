// AXI read master reset-value miter

module slr_miter_axi_rd
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input glb_cfg_t i_glb,
    input ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input logic [NUM_CTX-1:0] i_ctx_halted,
    input logic [2:0] i_req_valid,
    input rd_req_t [2:0] i_req,
    input logic [2:0] i_rsp_ready,
    input logic i_arready,
    input logic i_rvalid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic [1:0] i_rresp,
    input logic i_rlast
);

  typedef struct packed {
    logic [2:0] req_ready;
    logic [2:0] rsp_valid;
    rd_rsp_t rsp;
    logic arvalid;
    logic [ADDR_W-1:0] araddr;
    logic [AXI_ID_W-1:0] arid;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic [2:0] arprot;
    logic [3:0] arcache;
    logic [SID_W-1:0] aruser;
    logic rready;
    logic [NUM_CTX-1:0] ctx_rd_ok;
    logic [NUM_CTX-1:0] ctx_busy;
    logic [NUM_CTX-1:0] ctx_progress;
    logic err_valid;
    bus_err_t err;
    logic idle;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic started_r = 1'b0;
  logic [NUM_IDS-1:0][7:0] open_r;

  // both copies under one reset
  slr_axi_rd u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glb(i_glb),
      .i_ctx_cfg(i_ctx_cfg),
      .i_ctx_halted(i_ctx_halted),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_rsp_ready(i_rsp_ready),
      .i_arready(i_arready),
      .i_rvalid(i_rvalid),
      .i_rdata(i_rdata),
      .i_rid(i_rid),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .o_req_ready(gold.req_ready),
      .o_rsp_valid(gold.rsp_valid),
      .o_rsp(gold.rsp),
      .o_arvalid(gold.arvalid),
      .o_araddr(gold.araddr),
      .o_arid(gold.arid),
      .o_arlen(gold.arlen),
      .o_arsize(gold.arsize),
      .o_arburst(gold.arburst),
      .o_arprot(gold.arprot),
      .o_arcache(gold.arcache),
      .o_aruser(gold.aruser),
      .o_rready(gold.rready),
      .o_ctx_rd_ok(gold.ctx_rd_ok),
      .o_ctx_busy(gold.ctx_busy),
      .o_ctx_progress(gold.ctx_progress),
      .o_err_valid(gold.err_valid),
      .o_err(gold.err),
      .o_idle(gold.idle)
  );

  slr_axi_rd_gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_glb(i_glb),
      .i_ctx_cfg(i_ctx_cfg),
      .i_ctx_halted(i_ctx_halted),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .i_rsp_ready(i_rsp_ready),
      .i_arready(i_arready),
      .i_rvalid(i_rvalid),
      .i_rdata(i_rdata),
      .i_rid(i_rid),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .o_req_ready(gate.req_ready),
      .o_rsp_valid(gate.rsp_valid),
      .o_rsp(gate.rsp),
      .o_arvalid(gate.arvalid),
      .o_araddr(gate.araddr),
      .o_arid(gate.arid),
      .o_arlen(gate.arlen),
      .o_arsize(gate.arsize),
      .o_arburst(gate.arburst),
      .o_arprot(gate.arprot),
      .o_arcache(gate.arcache),
      .o_aruser(gate.aruser),
      .o_rready(gate.rready),
      .o_ctx_rd_ok(gate.ctx_rd_ok),
      .o_ctx_busy(gate.ctx_busy),
      .o_ctx_progress(gate.ctx_progress),
      .o_err_valid(gate.err_valid),
      .o_err(gate.err),
      .o_idle(gate.idle)
  );

  // start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // count the bursts open on each ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        open_r[i] <= open_r[i]
            + 8'(gold.arvalid && i_arready && gold.arid == AXI_ID_W'(i))
            - 8'(i_rvalid && gold.rready && i_rlast && i_rid == AXI_ID_W'(i));
      end
    end
  end

  // Let the memory return beats only on IDs with a burst open, as AXI
  // requires of a slave.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_rvalid || open_r[i_rid] != '0);
  end

  // The response bus is compared only while a client sees it valid.
  always_comb begin
    if (started_r) begin
      assert (gold.rsp_valid == gate.rsp_valid);
      assert (gold.rsp_valid == '0 || gold.rsp == gate.rsp);
      assert ({gold.req_ready, gold.arvalid, gold.araddr, gold.arid, gold.arlen, gold.arsize,
               gold.arburst, gold.arprot, gold.arcache, gold.aruser, gold.rready, gold.ctx_rd_ok,
               gold.ctx_busy, gold.ctx_progress, gold.err_valid, gold.err, gold.idle} ==
              {gate.req_ready, gate.arvalid, gate.araddr, gate.arid, gate.arlen, gate.arsize,
               gate.arburst, gate.arprot, gate.arcache, gate.aruser, gate.rready, gate.ctx_rd_ok,
               gate.ctx_busy, gate.ctx_progress, gate.err_valid, gate.err, gate.idle});
    end
  end

endmodule
