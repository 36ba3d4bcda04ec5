// placeholder until the unit lands

module slr_out
  import slr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  glb_cfg_t                            i_glb,
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  job_t [NUM_CTX-1:0]                  i_job,
  input  logic [NUM_EYES-1:0]                 i_rows_valid,
  output logic [NUM_EYES-1:0]                 o_rows_ready,
  input  sharp_out_t [NUM_EYES-1:0]           i_rows,
  input  logic                                i_be_valid,
  output logic                                o_be_ready,
  input  be_quad_t                            i_be,
  output logic [NUM_EYES-1:0]                 o_disp_tvalid,
  input  logic [NUM_EYES-1:0]                 i_disp_tready,
  output logic [NUM_EYES-1:0][AXIS_DATA_W-1:0] o_disp_tdata,
  output logic [NUM_EYES-1:0]                 o_disp_tuser,
  output logic [NUM_EYES-1:0]                 o_disp_tlast,
  output logic                                o_awvalid,
  input  logic                                i_awready,
  output logic [ADDR_W-1:0]                   o_awaddr,
  output logic [AXI_ID_W-1:0]                 o_awid,
  output logic [7:0]                          o_awlen,
  output logic [2:0]                          o_awsize,
  output logic [1:0]                          o_awburst,
  output logic [2:0]                          o_awprot,
  output logic [3:0]                          o_awcache,
  output logic [SID_W-1:0]                    o_awuser,
  output logic                                o_wvalid,
  input  logic                                i_wready,
  output logic [AXI_DATA_W-1:0]               o_wdata,
  output logic [AXI_STRB_W-1:0]               o_wstrb,
  output logic                                o_wlast,
  input  logic                                i_bvalid,
  output logic                                o_bready,
  input  logic [AXI_ID_W-1:0]                 i_bid,
  input  logic [1:0]                          i_bresp,
  output logic [NUM_EYES-1:0][15:0]           o_lines_consumed,
  output logic [NUM_EYES-1:0]                 o_underrun_evt,
  output logic [NUM_EYES-1:0]                 o_frame_done_evt,
  output logic [NUM_CTX-1:0]                  o_job_done,
  output logic [NUM_CTX-1:0]                  o_job_progress,
  output logic [NUM_CTX-1:0]                  o_ctx_busy,
  output logic                                o_err_valid,
  output bus_err_t                            o_err,
  output logic                                o_idle
);

  assign o_rows_ready = '0;
  assign o_be_ready = '0;
  assign o_disp_tvalid = '0;
  assign o_disp_tdata = '0;
  assign o_disp_tuser = '0;
  assign o_disp_tlast = '0;
  assign o_awvalid = '0;
  assign o_awaddr = '0;
  assign o_awid = '0;
  assign o_awlen = '0;
  assign o_awsize = '0;
  assign o_awburst = '0;
  assign o_awprot = '0;
  assign o_awcache = '0;
  assign o_awuser = '0;
  assign o_wvalid = '0;
  assign o_wdata = '0;
  assign o_wstrb = '0;
  assign o_wlast = '0;
  assign o_bready = '0;
  assign o_lines_consumed = '0;
  assign o_underrun_evt = '0;
  assign o_frame_done_evt = '0;
  assign o_job_done = '0;
  assign o_job_progress = '0;
  assign o_ctx_busy = '0;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_idle = '0;

endmodule
