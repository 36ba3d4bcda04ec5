// Perspective divide

module slr_pdiv
  import slr_pkg::*;
  import slr_pdiv_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic signed [31:0] i_w_thresh,
    input  logic               i_in_valid,
    output logic               o_in_ready,
    input  xform_out_t         i_in,
    output logic               o_out_valid,
    input  logic               i_out_ready,
    output pdiv_out_t          o_out
);

  // carry stage 0 finds the leading one, stage 1 holds the divisor
  localparam int CARRY_LAST = DIV_STAGES + 1;

  logic                        advance_nxt;
  logic                        advance_r;
  logic                        skid_valid;
  logic      [NUM_SAMPLES-1:0] lane_advance;

  logic                        in_valid_r;
  slot_t                       in_slot_r;
  logic      [   CARRY_LAST:0] carry_valid_r;
  slot_t     [   CARRY_LAST:0] carry_slot_r;
  logic                        mul_valid_r;
  slot_t                       mul_slot_r;
  logic                        pair_valid_r;
  slot_t                       pair_slot_r;
  logic                        prod_valid_r;
  slot_t                       prod_slot_r;
  logic                        out_valid_r;
  pdiv_out_t                   out_r;

  assign o_in_ready = advance_r && i_rst_n;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      carry_valid_r <= '0;
      mul_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      prod_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (advance_r) begin
      in_valid_r <= i_in_valid;
      carry_valid_r <= {carry_valid_r[CARRY_LAST-1:0], in_valid_r};
      mul_valid_r <= carry_valid_r[CARRY_LAST];
      pair_valid_r <= mul_valid_r;
      prod_valid_r <= pair_valid_r;
      out_valid_r <= prod_valid_r;
    end
  end

  // carry the slot alongside the lanes
  always_ff @(posedge i_clk) begin
    if (advance_r) begin
      in_slot_r <= i_in.slot;
      carry_slot_r <= {carry_slot_r[CARRY_LAST-1:0], in_slot_r};
      mul_slot_r <= carry_slot_r[CARRY_LAST];
      pair_slot_r <= mul_slot_r;
      prod_slot_r <= pair_slot_r;
      out_r.slot <= prod_slot_r;
    end
  end

  // one lane per sample
  for (genvar s = 0; s < NUM_SAMPLES; s++) begin : g_lane
    slr_pdiv_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_advance_nxt(advance_nxt),
        .i_div_valid  (carry_valid_r[1]),
        .i_w_thresh   (i_w_thresh),
        .i_trip       (i_in.trip[s]),
        .o_uv         (out_r.uv[s]),
        .o_advance    (lane_advance[s])
    );
  end

  slr_pipe_skid #(
      .WIDTH($bits(pdiv_out_t))
  ) u_tail (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stage_valid(prod_valid_r),
      .i_last_valid (out_valid_r),
      .i_last_data  (out_r),
      .o_advance_nxt(advance_nxt),
      .o_advance    (advance_r),
      .o_valid      (skid_valid),
      .i_ready      (i_out_ready),
      .o_data       (o_out)
  );

  assign o_out_valid = skid_valid;

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
  a_lane_advance_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_advance == {NUM_SAMPLES{advance_r}});
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid}));
`endif

endmodule
