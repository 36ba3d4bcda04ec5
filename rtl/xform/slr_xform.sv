// Homography transform

module slr_xform
  import slr_pkg::*;
  import slr_xform_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  pose_set_t  i_pose,
    input  logic       i_in_valid,
    output logic       o_in_ready,
    input  mesh_out_t  i_in,
    output logic       o_out_valid,
    input  logic       i_out_ready,
    output xform_out_t o_out
);

  logic                                       advance_nxt;
  logic                                       advance_r;
  logic                                       skid_valid;
  logic        [NUM_SAMPLES-1:0]              lane_advance;

  logic                                       in_valid_r;
  slot_t                                      in_slot_r;
  logic                                       sel_valid_r;
  slot_t                                      sel_slot_r;
  logic signed [            8:0][HCOEF_W-1:0] sel_h_r;
  logic                                       pp_valid_r;
  slot_t                                      pp_slot_r;
  hconst_t                                    pp_const_r;
  logic                                       term_valid_r;
  slot_t                                      term_slot_r;
  logic                                       out_valid_r;
  xform_out_t                                 out_r;

  assign o_in_ready = advance_r && i_rst_n;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      sel_valid_r  <= 1'b0;
      pp_valid_r   <= 1'b0;
      term_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else if (advance_r) begin
      in_valid_r   <= i_in_valid;
      sel_valid_r  <= in_valid_r;
      pp_valid_r   <= sel_valid_r;
      term_valid_r <= pp_valid_r;
      out_valid_r  <= term_valid_r;
    end
  end

  // Select the layer's homography from registered slot fields, so the
  // sixteen-way pose mux does not start at the mesh output.
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      in_slot_r   <= i_in.slot;
      sel_slot_r  <= in_slot_r;
      sel_h_r     <= i_pose[in_slot_r.eye][in_slot_r.pose_bank][in_slot_r.layer].h;
      pp_slot_r   <= sel_slot_r;
      pp_const_r  <= {sel_h_r[8], sel_h_r[5], sel_h_r[2]};
      term_slot_r <= pp_slot_r;
      out_r.slot  <= term_slot_r;
    end
  end

  // one lane per sample
  for (genvar s = 0; s < NUM_SAMPLES; s++) begin : g_lane
    slr_xform_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_advance_nxt(advance_nxt),
        .i_pos        (i_in.pos[s]),
        .i_coef       ({sel_h_r[7], sel_h_r[6], sel_h_r[4], sel_h_r[3], sel_h_r[1], sel_h_r[0]}),
        .i_const      (pp_const_r),
        .o_trip       (out_r.trip[s]),
        .o_advance    (lane_advance[s])
    );
  end

  slr_pipe_skid #(
      .WIDTH($bits(xform_out_t))
  ) u_tail (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stage_valid(term_valid_r),
      .i_last_valid (out_valid_r),
      .i_last_data  (out_r),
      .o_advance_nxt(advance_nxt),
      .o_advance    (advance_r),
      .o_valid      (skid_valid),
      .i_ready      (i_out_ready),
      .o_data       (o_out)
  );

  // offer nothing in a cycle that samples reset
  assign o_out_valid = skid_valid && i_rst_n;

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_lane_advance_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_advance == {NUM_SAMPLES{advance_r}});
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid}));
`endif

endmodule
