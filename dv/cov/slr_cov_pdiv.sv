// Divide cover points

module slr_cov_pdiv
  import slr_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_take,
    input logic signed [31:0] i_w_thresh,
    input xform_out_t         i_in
);

  logic at_threshold;
  logic at_or_below_zero;

  // classify the W of every sample of a textured slot
  always_comb begin
    logic signed [WF_W-1:0] thresh;

    thresh = WF_W'(i_w_thresh) <<< 26;
    at_threshold = 1'b0;
    at_or_below_zero = 1'b0;
    if (i_take && !i_in.slot.bg && !i_in.slot.fill) begin
      for (int s = 0; s < NUM_SAMPLES; s++) begin
        if (i_in.trip[s].w == thresh) at_threshold = 1'b1;
        if (i_in.trip[s].w <= 0) at_or_below_zero = 1'b1;
      end
    end
  end

  c_w_at_threshold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_threshold);

  c_w_at_or_below_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_or_below_zero);

endmodule
