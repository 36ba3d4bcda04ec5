// Blend of one layer into one composite channel

module slr_filt_blend
  import slr_pkg::*;
  import slr_filt_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_en,
    input  fchan_t i_dst,
    // 16368 - alpha of the layer
    input  fchan_t i_transp,
    input  fchan_t i_color,
    // layer valid and the pixel in its mask
    input  logic   i_write,
    // four stages after the inputs
    output fchan_t o_dst
);

  localparam int STEPS = BLEND_STEPS - 1;

  fchan_t [STEPS-1:0] dst_r;
  fchan_t [STEPS-1:0] color_r;
  logic [STEPS-1:0] write_r;
  logic [1:0][PART_W-1:0] part_r;
  logic [1:0][BIAS_W-1:0] acc_r;
  fchan_t out_r;

  // carry the composite, colour and write flag to the last step
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dst_r[0]   <= i_dst;
      color_r[0] <= i_color;
      write_r[0] <= i_write;
      for (int k = 1; k < STEPS; k++) begin
        dst_r[k]   <= dst_r[k-1];
        color_r[k] <= color_r[k-1];
        write_r[k] <= write_r[k-1];
      end
    end
  end

  // Form two partial products of (16368 - a) d, add them with the rounding
  // of q and the bias of 512, then shift.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic [PROD_W-1:0] prod;
      logic [BIAS_W-1:0] biased;

      part_r[0] <= PART_W'(i_transp) * PART_W'(i_dst[SPLIT_W-1:0]);
      part_r[1] <= PART_W'(i_transp) * PART_W'(i_dst[FCH_W-1:SPLIT_W]);
      prod = (PROD_W'(part_r[1]) << SPLIT_W) + PROD_W'(part_r[0]) + PROD_W'(BLEND_ROUND);
      acc_r[0] <= BIAS_W'(prod >> FRAC_W);
      biased = acc_r[0] + (acc_r[0] >> CH_W);
      acc_r[1] <= biased >> CH_W;
    end
  end

  // add the layer colour with its clamp
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic [FCH_W:0] total;

      total = {1'b0, color_r[STEPS-1]} + (FCH_W + 1)'(acc_r[1]);
      if (write_r[STEPS-1]) begin
        out_r <= (total > (FCH_W + 1)'(FCH_MAX)) ? FCH_MAX : total[FCH_W-1:0];
      end else begin
        out_r <= dst_r[STEPS-1];
      end
    end
  end

  assign o_dst = out_r;

endmodule
