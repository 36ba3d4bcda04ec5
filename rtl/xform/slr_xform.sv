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

  logic                                       in_valid_r;
  slot_t                                      in_slot_r;
  pos_t        [NUM_SAMPLES-1:0]              in_pos_r;
  logic signed [            8:0][HCOEF_W-1:0] in_h_r;

  logic                                       pp_valid_r;
  slot_t                                      pp_slot_r;
  sample_pp_t  [NUM_SAMPLES-1:0]              pp_r;
  hconst_t                                    pp_const_r;

  logic                                       out_valid_r;
  xform_out_t                                 out_r;

  // Stage enables are common to the whole pipeline. i_out_ready reaches every
  // enable, so the consumer must drive it from flops (slr_pdiv does).
  assign advance = !out_valid_r || i_out_ready;
  assign o_in_ready = advance && i_rst_n;
  assign o_out_valid = out_valid_r && i_rst_n;
  assign o_out = out_r;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      pp_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (advance) begin
      in_valid_r  <= i_in_valid;
      pp_valid_r  <= in_valid_r;
      out_valid_r <= pp_valid_r;
    end
  end

  // capture slot, positions and the layer's homography
  always_ff @(posedge i_clk) begin
    if (advance) begin
      in_slot_r <= i_in.slot;
      in_pos_r <= i_in.pos;
      in_h_r <= i_pose[i_in.slot.eye][i_in.slot.pose_bank][i_in.slot.layer].h;
    end
  end

  // partial products
  always_ff @(posedge i_clk) begin
    if (advance) begin
      pp_slot_r  <= in_slot_r;
      pp_const_r <= {in_h_r[8], in_h_r[5], in_h_r[2]};
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        pp_r[s][0] <= split_mul(in_h_r[0], in_pos_r[s].x);
        pp_r[s][1] <= split_mul(in_h_r[1], in_pos_r[s].y);
        pp_r[s][2] <= split_mul(in_h_r[3], in_pos_r[s].x);
        pp_r[s][3] <= split_mul(in_h_r[4], in_pos_r[s].y);
        pp_r[s][4] <= split_mul(in_h_r[6], in_pos_r[s].x);
        pp_r[s][5] <= split_mul(in_h_r[7], in_pos_r[s].y);
      end
    end
  end

  // sum products and offsets into X, Y and W
  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_r.slot <= pp_slot_r;
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        // The low 16 bits of X and Y are dropped by the format of Xt and Yt.
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [SUM_W-1:0] x_sum;
        logic signed [SUM_W-1:0] y_sum;
        /* verilator lint_on UNUSEDSIGNAL */
        logic signed [SUM_W-1:0] w_sum;
        x_sum = join_mul(pp_r[s][0]) + join_mul(pp_r[s][1]) +
            (SUM_W'($signed(pp_const_r[0])) <<< 18);
        y_sum = join_mul(pp_r[s][2]) + join_mul(pp_r[s][3]) +
            (SUM_W'($signed(pp_const_r[1])) <<< 18);
        w_sum = join_mul(pp_r[s][4]) + join_mul(pp_r[s][5]) +
            (SUM_W'($signed(pp_const_r[2])) <<< 26);
        out_r.trip[s].x <= x_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
        out_r.trip[s].y <= y_sum[XT_SHIFT+XT_W-1:XT_SHIFT];
        out_r.trip[s].w <= w_sum[WF_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid}));
`endif

endmodule
