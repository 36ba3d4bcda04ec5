// Mesh fetch and sample positions

module slr_mesh
  import slr_pkg::*;
  import slr_mesh_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  glb_cfg_t                       i_glb,
    input  bind_set_t                      i_bind,
    input  owner_t    [NUM_SLOTS_BIND-1:0] i_slot_owner,
    input  logic      [       NUM_CTX-1:0] i_ctx_halted,
    input  logic      [       NUM_CTX-1:0] i_ctx_drain,
    input  logic                           i_pf_valid,
    output logic                           o_pf_ready,
    input  pf_req_t                        i_pf,
    output logic      [      NUM_EYES-1:0] o_pf_done,
    input  logic                           i_vtx_valid,
    output logic                           o_vtx_ready,
    input  vtx_req_t                       i_vtx,
    output logic                           o_vtx_done,
    output logic      [   VTX_ENTRY_W-1:0] o_vtx_done_entry,
    output logic                           o_vtx_used,
    output logic      [   VTX_ENTRY_W-1:0] o_vtx_used_entry,
    input  logic                           i_slot_valid,
    output logic                           o_slot_ready,
    input  slot_t                          i_slot,
    output logic                           o_out_valid,
    input  logic                           i_out_ready,
    output mesh_out_t                      o_out,
    output logic                           o_rd_req_valid,
    input  logic                           i_rd_req_ready,
    output rd_req_t                        o_rd_req,
    input  logic                           i_rd_rsp_valid,
    output logic                           o_rd_rsp_ready,
    input  rd_rsp_t                        i_rd_rsp
);

  logic     [   NUM_EYES-1:0]                      slice_start;
  logic     [NUM_VTX_TILES-1:0]                    vtx_live;
  vtx_tile_t [NUM_VTX_TILES-1:0]                   vtx_tile;
  logic     [   NUM_EYES-1:0][1:0][NUM_LAYERS-1:0] rt_poison;
  logic     [   NUM_EYES-1:0][1:0][NUM_LAYERS-1:0][1:0] rt_rows;
  logic     [NUM_VTX_TILES-1:0][NUM_LAYERS-1:0]    be_poison;
  logic     [NUM_VB_RAMS-1:0]                      vb_we;
  logic     [  VB_ADDR_W-1:0]                      vb_waddr;
  vertex_t                                         vb_wdata;
  logic     [NUM_VB_RAMS-1:0]                      vb_re;
  logic     [NUM_VB_RAMS-1:0][VB_ADDR_W-1:0]       vb_raddr;
  vertex_t  [NUM_VB_RAMS-1:0]                      vb_rdata;

  // fetch vertices into the buffer
  slr_mesh_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_glb         (i_glb),
      .i_bind        (i_bind),
      .i_slot_owner  (i_slot_owner),
      .i_ctx_halted  (i_ctx_halted),
      .i_ctx_drain   (i_ctx_drain),
      .i_pf_valid    (i_pf_valid),
      .o_pf_ready    (o_pf_ready),
      .i_pf          (i_pf),
      .o_pf_done     (o_pf_done),
      .i_slice_start (slice_start),
      .i_vtx_valid   (i_vtx_valid),
      .o_vtx_ready   (o_vtx_ready),
      .i_vtx         (i_vtx),
      .o_vtx_done    (o_vtx_done),
      .o_vtx_done_entry(o_vtx_done_entry),
      .o_vtx_live    (vtx_live),
      .o_vtx_tile    (vtx_tile),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .i_rd_rsp      (i_rd_rsp),
      .o_vb_we       (vb_we),
      .o_vb_addr     (vb_waddr),
      .o_vb_data     (vb_wdata),
      .o_rt_poison   (rt_poison),
      .o_rt_rows     (rt_rows),
      .o_be_poison   (be_poison)
  );

  // vertex buffer, one RAM per column and row parity
  for (genvar r = 0; r < NUM_VB_RAMS; r++) begin : g_vb
    slr_ram_1r1w #(
        .DEPTH(VB_DEPTH),
        .WIDTH(VERTEX_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (vb_we[r]),
        .i_waddr(vb_waddr),
        .i_wdata(vb_wdata),
        .i_re   (vb_re[r]),
        .i_raddr(vb_raddr[r]),
        .o_rdata(vb_rdata[r])
    );
  end

  // interpolate the positions of each slot
  slr_mesh_interp u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bind       (i_bind),
      .i_slot_valid (i_slot_valid),
      .o_slot_ready (o_slot_ready),
      .i_slot       (i_slot),
      .o_out_valid  (o_out_valid),
      .i_out_ready  (i_out_ready),
      .o_out        (o_out),
      .o_vb_re      (vb_re),
      .o_vb_raddr   (vb_raddr),
      .i_vb_rdata   (vb_rdata),
      .o_slice_start(slice_start),
      .i_vtx_live   (vtx_live),
      .i_vtx_tile   (vtx_tile),
      .o_vtx_used   (o_vtx_used),
      .o_vtx_used_entry(o_vtx_used_entry),
      .i_rt_poison  (rt_poison),
      .i_rt_rows    (rt_rows),
      .i_be_poison  (be_poison)
  );

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> (!o_out_valid && !o_slot_ready && !o_pf_ready && !o_rd_req_valid && !o_rd_rsp_ready));
`endif

endmodule
