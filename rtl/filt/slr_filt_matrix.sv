// Colour matrix of one channel

module slr_filt_matrix
  import slr_pkg::*;
  import slr_filt_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_en,
    input  fchan_t                        i_luma,
    input  fchan_t                        i_cb,
    input  fchan_t                        i_cr,
    input  logic   [CH_W-1:0]             i_y_offset,
    input  logic   [CH_W-1:0]             i_c_offset,
    // Y, Cb and Cr coefficients, read at the product stage
    input  logic   [     2:0][COEF_W-1:0] i_coef,
    // two stages after the samples
    output fchan_t                        o_color
);

  logic [2:0][YUV_DIFF_W-1:0] diff_r;
  logic [2:0][YUV_PROD_W-1:0] prod_r;

  // subtract the offsets
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic signed [YUV_DIFF_W-1:0] y_offset;
      logic signed [YUV_DIFF_W-1:0] c_offset;

      y_offset = $signed({1'b0, i_y_offset, FRAC_W'(0)});
      c_offset = $signed({1'b0, i_c_offset, FRAC_W'(0)});
      diff_r[0] <= $signed({1'b0, i_luma}) - y_offset;
      diff_r[1] <= $signed({1'b0, i_cb}) - c_offset;
      diff_r[2] <= $signed({1'b0, i_cr}) - c_offset;
    end
  end

  // matrix products
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int k = 0; k < 3; k++) begin
        prod_r[k] <= $signed(i_coef[k]) * $signed(diff_r[k]);
      end
    end
  end

  // sum, round and clamp to the channel range
  always_comb begin
    logic signed [YUV_SUM_W-1:0] sum;
    logic signed [YUV_SUM_W-1:0] scaled;

    sum = YUV_SUM_W'($signed(prod_r[0])) + YUV_SUM_W'($signed(prod_r[1])) +
        YUV_SUM_W'($signed(prod_r[2])) + YUV_SUM_W'(1 << (YUV_SHIFT - 1));
    scaled = sum >>> YUV_SHIFT;
    if (scaled < 0) o_color = '0;
    else if (scaled > YUV_SUM_W'(CH_MAX)) o_color = FCH_MAX;
    else o_color = {scaled[CH_W-1:0], FRAC_W'(0)};
  end

endmodule
