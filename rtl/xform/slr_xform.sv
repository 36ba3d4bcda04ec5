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

  logic                                       advance;
  logic                                       skid_ready;
  logic                                       skid_valid;

  logic                                       in_valid_r;
  slot_t                                      in_slot_r;
  pos_t        [NUM_SAMPLES-1:0]              in_pos_r;

  logic                                       sel_valid_r;
  slot_t                                      sel_slot_r;
  pos_t        [NUM_SAMPLES-1:0]              sel_pos_r;
  logic signed [            8:0][HCOEF_W-1:0] sel_h_r;

  logic                                       pp_valid_r;
  slot_t                                      pp_slot_r;
  sample_pp_t  [NUM_SAMPLES-1:0]              pp_r;
  hconst_t                                    pp_const_r;

  logic                                       term_valid_r;
  slot_t                                      term_slot_r;
  sample_term_t [NUM_SAMPLES-1:0]             term_r;

  logic                                       out_valid_r;
  xform_out_t                                 out_r;

  // The skid ready comes from a flop, so no stage enable waits on the
  // divider's ready.
  assign advance = !out_valid_r || skid_ready;
  assign o_in_ready = advance && i_rst_n;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      sel_valid_r  <= 1'b0;
      pp_valid_r   <= 1'b0;
      term_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else if (advance) begin
      in_valid_r   <= i_in_valid;
      sel_valid_r  <= in_valid_r;
      pp_valid_r   <= sel_valid_r;
      term_valid_r <= pp_valid_r;
      out_valid_r  <= term_valid_r;
    end
  end

  // capture slot and positions
  always_ff @(posedge i_clk) begin
    if (advance) begin
      in_slot_r <= i_in.slot;
      in_pos_r  <= i_in.pos;
    end
  end

  // Select the layer's homography from registered slot fields, so the
  // sixteen-way pose mux does not start at the mesh output.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      sel_slot_r <= in_slot_r;
      sel_pos_r  <= in_pos_r;
      sel_h_r    <= i_pose[in_slot_r.eye][in_slot_r.pose_bank][in_slot_r.layer].h;
    end
  end

  // partial products
  always_ff @(posedge i_clk) begin
    if (advance) begin
      pp_slot_r  <= sel_slot_r;
      pp_const_r <= {sel_h_r[8], sel_h_r[5], sel_h_r[2]};
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        pp_r[s][0] <= split_mul(sel_h_r[0], sel_pos_r[s].x);
        pp_r[s][1] <= split_mul(sel_h_r[1], sel_pos_r[s].y);
        pp_r[s][2] <= split_mul(sel_h_r[3], sel_pos_r[s].x);
        pp_r[s][3] <= split_mul(sel_h_r[4], sel_pos_r[s].y);
        pp_r[s][4] <= split_mul(sel_h_r[6], sel_pos_r[s].x);
        pp_r[s][5] <= split_mul(sel_h_r[7], sel_pos_r[s].y);
      end
    end
  end

  // join each product, the offset rides with the second one
  always_ff @(posedge i_clk) begin
    if (advance) begin
      term_slot_r <= pp_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        term_r[s].x[0] <= join_mul(pp_r[s][0]);
        term_r[s].x[1] <= join_mul(pp_r[s][1]) + (SUM_W'($signed(pp_const_r[0])) <<< 18);
        term_r[s].y[0] <= join_mul(pp_r[s][2]);
        term_r[s].y[1] <= join_mul(pp_r[s][3]) + (SUM_W'($signed(pp_const_r[1])) <<< 18);
        term_r[s].w[0] <= join_mul(pp_r[s][4]);
        term_r[s].w[1] <= join_mul(pp_r[s][5]) + (SUM_W'($signed(pp_const_r[2])) <<< 26);
      end
    end
  end

  // add the two terms into X, Y and W
  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_r.slot <= term_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        // The low 16 bits of X and Y are dropped by the format of Xt and Yt.
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [SUM_W-1:0] x_sum;
        logic signed [SUM_W-1:0] y_sum;
        /* verilator lint_on UNUSEDSIGNAL */
        logic signed [SUM_W-1:0] w_sum;
        x_sum = term_r[s].x[0] + term_r[s].x[1];
        y_sum = term_r[s].y[0] + term_r[s].y[1];
        w_sum = term_r[s].w[0] + term_r[s].w[1];
        out_r.trip[s].x <= x_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
        out_r.trip[s].y <= y_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
        out_r.trip[s].w <= w_sum[WF_W-1:0];
      end
    end
  end

  slr_skid #(
      .WIDTH($bits(xform_out_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .o_ready(skid_ready),
      .i_data (out_r),
      .o_valid(skid_valid),
      .i_ready(i_out_ready),
      .o_data (o_out)
  );

  // offer nothing in a cycle that samples reset
  assign o_out_valid = skid_valid && i_rst_n;

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_skid_takes_last_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_valid_r && advance) |-> skid_ready);
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid}));
`endif

endmodule
