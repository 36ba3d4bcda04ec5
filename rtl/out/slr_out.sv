// Display outputs and writeback

module slr_out
  import slr_pkg::*;
  import slr_out_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // only the panel, layout, enable, security and underrun fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                                         i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_cfg_t   [   NUM_CTX-1:0]                      i_ctx_cfg,
    input  job_t       [   NUM_CTX-1:0]                      i_job,
    input  logic       [   NUM_CTX-1:0]                      i_ctx_halted,
    input  logic       [  NUM_EYES-1:0]                      i_rows_valid,
    output logic       [  NUM_EYES-1:0]                      o_rows_ready,
    input  sharp_out_t [  NUM_EYES-1:0]                      i_rows,
    input  logic                                             i_be_valid,
    output logic                                             o_be_ready,
    input  be_quad_t                                         i_be,
    output logic       [  NUM_EYES-1:0]                      o_disp_tvalid,
    input  logic       [  NUM_EYES-1:0]                      i_disp_tready,
    output logic       [  NUM_EYES-1:0][    AXIS_DATA_W-1:0] o_disp_tdata,
    output logic       [  NUM_EYES-1:0]                      o_disp_tuser,
    output logic       [  NUM_EYES-1:0]                      o_disp_tlast,
    output logic                                             o_awvalid,
    input  logic                                             i_awready,
    output logic       [    ADDR_W-1:0]                      o_awaddr,
    output logic       [  AXI_ID_W-1:0]                      o_awid,
    output logic       [           7:0]                      o_awlen,
    output logic       [           2:0]                      o_awsize,
    output logic       [           1:0]                      o_awburst,
    output logic       [           2:0]                      o_awprot,
    output logic       [           3:0]                      o_awcache,
    output logic       [     SID_W-1:0]                      o_awuser,
    output logic                                             o_wvalid,
    input  logic                                             i_wready,
    output logic       [AXI_DATA_W-1:0]                      o_wdata,
    output logic       [AXI_STRB_W-1:0]                      o_wstrb,
    output logic                                             o_wlast,
    input  logic                                             i_bvalid,
    output logic                                             o_bready,
    input  logic       [  AXI_ID_W-1:0]                      i_bid,
    input  logic       [           1:0]                      i_bresp,
    output logic       [  NUM_EYES-1:0][               15:0] o_lines_consumed,
    output logic       [  NUM_EYES-1:0]                      o_quad_taken,
    output logic       [  NUM_EYES-1:0]                      o_underrun_evt,
    output logic       [  NUM_EYES-1:0]                      o_frame_done_evt,
    output logic       [  NUM_EYES-1:0]                      o_lead_low,
    output logic       [   NUM_CTX-1:0]                      o_job_done,
    output logic       [   NUM_CTX-1:0]                      o_job_progress,
    output logic       [   NUM_CTX-1:0]                      o_ctx_busy,
    output logic       [   NUM_CTX-1:0][WB_STAGE_FREE_W-1:0] o_stage_free,
    output logic                                             o_err_valid,
    output bus_err_t                                         o_err,
    output logic                                             o_idle
);

  logic [NUM_EYES-1:0] first_ready;
  logic [  SLOT_W-1:0] start_lines;

  // Before a scan starts the scheduler issues whole row pairs up to the lead
  // target, and the last line issued waits for the line below it in the
  // sharpen window. A frame therefore waits for one line fewer than the lead
  // target, from one to five lines.
  always_comb begin
    if (i_glb.lead_target < 4'd2) begin
      start_lines = SLOT_W'(1);
    end else if (int'(i_glb.lead_target) > LINE_FIFO_LINES - 2) begin
      start_lines = SLOT_W'(LINE_FIFO_LINES - 3);
    end else begin
      start_lines = SLOT_W'(i_glb.lead_target - 4'd1);
    end
  end

  // one display output per eye, paired in side-by-side layout
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_disp
    slr_out_disp u_disp (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_enable          (i_glb.engine_en && i_glb.eye_en[e]),
        .i_width           (i_glb.width),
        .i_height          (i_glb.height),
        .i_sbs             (i_glb.layout_sbs),
        .i_secure          (i_glb.disp_secure),
        .i_underrun_color  (i_glb.underrun_color),
        .i_start_lines     (start_lines),
        .i_rows_valid      (i_rows_valid[e]),
        .o_rows_ready      (o_rows_ready[e]),
        .i_rows            (i_rows[e]),
        .o_first_ready     (first_ready[e]),
        .i_peer_first_ready(first_ready[NUM_EYES-1-e]),
        .o_tvalid          (o_disp_tvalid[e]),
        .i_tready          (i_disp_tready[e]),
        .o_tdata           (o_disp_tdata[e]),
        .o_tuser           (o_disp_tuser[e]),
        .o_tlast           (o_disp_tlast[e]),
        .o_lines_consumed  (o_lines_consumed[e]),
        .o_quad_taken      (o_quad_taken[e]),
        .o_underrun_evt    (o_underrun_evt[e]),
        .o_frame_done_evt  (o_frame_done_evt[e]),
        .o_lead_low        (o_lead_low[e])
    );
  end

  // writeback
  slr_out_wb u_wb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_width       (i_glb.width),
      .i_height      (i_glb.height),
      .i_ctx_cfg     (i_ctx_cfg),
      .i_job         (i_job),
      .i_ctx_halted  (i_ctx_halted),
      .i_be_valid    (i_be_valid),
      .o_be_ready    (o_be_ready),
      .i_be          (i_be),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_awaddr      (o_awaddr),
      .o_awid        (o_awid),
      .o_awlen       (o_awlen),
      .o_awsize      (o_awsize),
      .o_awburst     (o_awburst),
      .o_awprot      (o_awprot),
      .o_awcache     (o_awcache),
      .o_awuser      (o_awuser),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .o_wdata       (o_wdata),
      .o_wstrb       (o_wstrb),
      .o_wlast       (o_wlast),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready),
      .i_bid         (i_bid),
      .i_bresp       (i_bresp),
      .o_job_done    (o_job_done),
      .o_job_progress(o_job_progress),
      .o_ctx_busy    (o_ctx_busy),
      .o_stage_free  (o_stage_free),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err),
      .o_idle        (o_idle)
  );

`ifndef SYNTHESIS
  logic sbs_apart_r;
  logic sbs_in_step;

  // A layout set mid-frame leaves each output to finish its frame. The
  // outputs are in step once both wait at a frame's first beat and show it
  // together or not at all.
  assign sbs_in_step = i_glb.layout_sbs && (!sbs_apart_r
      || (o_disp_tuser[0] && o_disp_tuser[1] && (o_disp_tvalid[0] == o_disp_tvalid[1])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sbs_apart_r <= 1'b1;
    end else begin
      sbs_apart_r <= !sbs_in_step;
    end
  end

  a_sbs_valid_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sbs_in_step |-> (o_disp_tvalid[0] == o_disp_tvalid[1]));
  a_sbs_same_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sbs_in_step && o_disp_tvalid[0])
    |-> ((o_disp_tuser[0] == o_disp_tuser[1]) && (o_disp_tlast[0] == o_disp_tlast[1])));
  a_sbs_ready_together :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_glb.layout_sbs |-> (i_disp_tready[0] == i_disp_tready[1]));
`endif

endmodule
