// Mesh fetch and sample positions

module slr_mesh
  import slr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // inputs of the mesh fetch, which is not built
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                 i_glb,
    input  bind_set_t                i_bind,
    input  owner_t [NUM_SLOTS_BIND-1:0] i_slot_owner,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_pf_valid,
    output logic                     o_pf_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_req_t                  i_pf,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [NUM_EYES-1:0] o_pf_done,
    input  logic                     i_slot_valid,
    output logic                     o_slot_ready,
    input  slot_t                    i_slot,
    output logic                     o_out_valid,
    input  logic                     i_out_ready,
    output mesh_out_t                o_out,
    output logic                     o_rd_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     i_rd_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output rd_req_t                  o_rd_req,
    input  logic                     i_rd_rsp_valid,
    output logic                     o_rd_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t                  i_rd_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int POINT_W = COORD_W + 4;
  localparam int POS_SHIFT = POS_FRAC - 1;

  mesh_out_t                out_nxt;
  logic                     out_valid;
  logic      [NUM_EYES-1:0] pf_done_r;

  // take every prefetch at once and answer it in the next cycle
  assign o_pf_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_done_r <= '0;
    end else begin
      pf_done_r <= '0;
      if (i_pf_valid) begin
        pf_done_r[i_pf.eye] <= 1'b1;
      end
    end
  end

  assign o_pf_done = pf_done_r & {NUM_EYES{i_rst_n}};

  // pixel-centre positions, the same for the three channels
  always_comb begin
    out_nxt.slot = i_slot;
    for (int p = 0; p < NUM_PIX; p++) begin
      logic [COORD_W-1:0] pixel_x;
      logic [COORD_W-1:0] pixel_y;
      logic [POINT_W-1:0] point_x;
      logic [POINT_W-1:0] point_y;
      pos_t               position;

      pixel_x = {i_slot.x[COORD_W-1:1], i_slot.x[0] | p[0]};
      pixel_y = {i_slot.y[COORD_W-1:1], i_slot.y[0] | p[1]};
      point_x = {3'd0, pixel_x, 1'b1};
      point_y = {3'd0, pixel_y, 1'b1};
      if (i_slot.be) begin
        point_x = point_x << i_slot.scale;
        point_y = point_y << i_slot.scale;
      end
      position.x = $signed(POS_W'({point_x, POS_SHIFT'(0)}));
      position.y = $signed(POS_W'({point_y, POS_SHIFT'(0)}));
      for (int c = 0; c < NUM_CHAN; c++) begin
        out_nxt.pos[NUM_CHAN*p+c] = position;
      end
    end
  end

  // register the output behind a skid buffer
  slr_skid #(
      .WIDTH($bits(mesh_out_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_slot_valid),
      .o_ready(o_slot_ready),
      .i_data (out_nxt),
      .o_valid(out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out)
  );

  assign o_out_valid = out_valid && i_rst_n;

  // mesh mode fetch is not built, so the read client stays idle
  assign o_rd_req_valid = 1'b0;
  assign o_rd_req = '0;
  assign o_rd_rsp_ready = i_rst_n;

`ifndef SYNTHESIS
  a_pf_done_one_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pf_done));
  a_no_read_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_rsp_valid);
`endif

endmodule
