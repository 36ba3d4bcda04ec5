// Read tracker proof harness

module slr_fv_axi_rd
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
#(
    parameter int LIST_DEPTH = 2,
    parameter int QUEUE = 2,
    parameter int TAGS = 2,
    parameter int CTXS = 2
) (
    input logic                                i_clk,
    input glb_cfg_t                            i_glb,
    input ctx_cfg_t        [NUM_CTX-1:0]       i_ctx_cfg,
    input logic            [NUM_CTX-1:0]       i_ctx_halted,
    input logic            [        2:0]       i_req_valid,
    input rd_req_t         [        2:0]       i_req,
    input logic            [        2:0]       i_rsp_ready,
    input logic                                i_arready,
    input logic                                i_rvalid,
    input logic            [AXI_DATA_W-1:0]    i_rdata,
    input logic            [  AXI_ID_W-1:0]    i_rid,
    input logic            [           1:0]    i_rresp,
    input logic                                i_rlast
);

  localparam int SLAVE_DEPTH = 4;

  logic                          rst_n_r = 1'b0;
  logic     [        2:0]        req_ready;
  logic     [        2:0]        rsp_valid;
  rd_rsp_t                       rsp;
  logic                          arvalid;
  logic     [    ADDR_W-1:0]     araddr;
  logic     [  AXI_ID_W-1:0]     arid;
  logic     [           7:0]     arlen;
  logic     [           2:0]     arsize;
  logic     [           1:0]     arburst;
  logic     [           2:0]     arprot;
  logic     [           3:0]     arcache;
  logic     [     SID_W-1:0]     aruser;
  logic                          rready;
  logic     [   NUM_CTX-1:0]     ctx_rd_ok;
  logic     [   NUM_CTX-1:0]     ctx_busy;
  logic     [   NUM_CTX-1:0]     ctx_progress;
  logic     [   NUM_CTX-1:0]     ctx_limited;
  logic                          err_valid;
  bus_err_t                      err;
  logic                          idle;

  // hold reset for the first cycle only
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  slr_axi_rd #(
      .ID_LIST_DEPTH(LIST_DEPTH),
      .QUEUE_DEPTH  (QUEUE)
  ) u_axi_rd (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_glb         (i_glb),
      .i_ctx_cfg     (i_ctx_cfg),
      .i_ctx_halted  (i_ctx_halted),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .i_req         (i_req),
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp         (rsp),
      .o_arvalid     (arvalid),
      .i_arready     (i_arready),
      .o_araddr      (araddr),
      .o_arid        (arid),
      .o_arlen       (arlen),
      .o_arsize      (arsize),
      .o_arburst     (arburst),
      .o_arprot      (arprot),
      .o_arcache     (arcache),
      .o_aruser      (aruser),
      .i_rvalid      (i_rvalid),
      .o_rready      (rready),
      .i_rdata       (i_rdata),
      .i_rid         (i_rid),
      .i_rresp       (i_rresp),
      .i_rlast       (i_rlast),
      .o_ctx_rd_ok   (ctx_rd_ok),
      .o_ctx_busy    (ctx_busy),
      .o_ctx_progress(ctx_progress),
      .o_ctx_limited (ctx_limited),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_idle        (idle)
  );

  slr_axi_rd_props #(
      .TAGS  (TAGS),
      .CTXS  (CTXS),
      .OWED_W(6)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_req_valid(i_req_valid),
      .o_req_ready(req_ready),
      .i_req      (i_req),
      .o_rsp_valid(rsp_valid),
      .i_rsp_ready(i_rsp_ready),
      .o_rsp      (rsp),
      .o_idle     (idle)
  );

  // Model the AXI slave: each ID answers its bursts in order, with RLAST on
  // the last beat of each, and holds a beat that is not taken.
  logic [2**AXI_ID_W-1:0][2:0]                  burst_cnt_r;
  logic [2**AXI_ID_W-1:0][1:0]                  burst_head_r;
  logic [2**AXI_ID_W-1:0][SLAVE_DEPTH-1:0][3:0] burst_len_r;
  logic [2**AXI_ID_W-1:0][3:0]                  beat_r;
  logic                                         r_held_r;
  logic [AXI_ID_W+AXI_DATA_W+3:0]               r_prev_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      burst_cnt_r  <= '0;
      burst_head_r <= '0;
      beat_r       <= '0;
      r_held_r     <= 1'b0;
    end else begin
      for (int i = 0; i < 2 ** AXI_ID_W; i++) begin
        logic [2:0] count;
        count = burst_cnt_r[i];
        if (arvalid && i_arready && (int'(arid) == i)) begin
          burst_len_r[i][2'(burst_head_r[i] + 2'(count))] <= arlen[3:0];
          count = count + 1'b1;
        end
        if (i_rvalid && rready && (int'(i_rid) == i)) begin
          if (i_rlast) begin
            beat_r[i] <= '0;
            burst_head_r[i] <= burst_head_r[i] + 1'b1;
            count = count - 1'b1;
          end else begin
            beat_r[i] <= beat_r[i] + 1'b1;
          end
        end
        burst_cnt_r[i] <= count;
      end
      r_held_r <= i_rvalid && !rready;
      r_prev_r <= {i_rid, i_rdata, i_rresp, i_rlast, 1'b1};
    end
  end

  m_r_owed :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !i_rvalid || (burst_cnt_r[i_rid] != '0));
  m_r_last :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !i_rvalid || (i_rlast == (beat_r[i_rid] == burst_len_r[i_rid][burst_head_r[i_rid]])));
  m_r_hold :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !r_held_r || (i_rvalid && ({i_rid, i_rdata, i_rresp, i_rlast, 1'b1} == r_prev_r)));
  m_slave_room :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      !(arvalid && i_arready) || (burst_cnt_r[arid] != 3'(SLAVE_DEPTH)));

  // Keep requests to a few contexts and tags and to one or two beats. The
  // routing does not look at the tag, and every context has the same logic.
  for (genvar k = 0; k < 3; k++) begin : g_client
    m_req_small :
    assume property (@(posedge i_clk) disable iff (!rst_n_r)
        !i_req_valid[k] || ((int'(i_req[k].ctx) < CTXS) && (int'(i_req[k].tag) < TAGS)
                            && (i_req[k].len <= 4'd1)));
  end

  // hold the configuration still
  glb_cfg_t                    glb_r;
  ctx_cfg_t [NUM_CTX-1:0]      ctx_cfg_r;

  always_ff @(posedge i_clk) begin
    glb_r <= i_glb;
    ctx_cfg_r <= i_ctx_cfg;
  end

  m_cfg_still :
  assume property (@(posedge i_clk) disable iff (!rst_n_r)
      (i_glb == glb_r) && (i_ctx_cfg == ctx_cfg_r));

endmodule
