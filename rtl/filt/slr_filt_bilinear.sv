// Bilinear filter of one component

module slr_filt_bilinear
  import slr_pkg::*;
  import slr_filt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_en,
    input  chan_t  [NUM_TAPS-1:0] i_tap,
    input  logic   [WEIGHT_W-1:0] i_fx,
    // two stages after the taps and fx
    input  logic   [WEIGHT_W-1:0] i_fy,
    output fchan_t                o_filt
);

  logic        [           1:0][CH_W-1:0] hbase_r;
  hpart_t      [           1:0]           hpart_lo_r;
  hpart_t      [           1:0]           hpart_hi_r;
  logic        [     ROW_W-1:0]           row_r;
  logic signed [ROW_DIFF_W-1:0]           row_diff_r;
  logic        [     ROW_W-1:0]           vbase_r;
  vpart_t                                 vpart_lo_r;
  vpart_t                                 vpart_hi_r;
  fchan_t                                 filt_r;

  // Form the partial products of fx (t1 - t0) for both tap rows, one for
  // each half of fx. A weight of 1024 - fx is never formed.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic signed [TAP_DIFF_W-1:0] diff;
      for (int r = 0; r < 2; r++) begin
        diff = $signed({1'b0, i_tap[2*r+1]}) - $signed({1'b0, i_tap[2*r]});
        hbase_r[r] <= i_tap[2*r];
        hpart_lo_r[r] <= HPART_W'($signed({1'b0, i_fx[WGT_LO_W-1:0]}) * diff);
        hpart_hi_r[r] <= HPART_W'($signed({1'b0, i_fx[WEIGHT_W-1:WGT_LO_W]}) * diff);
      end
    end
  end

  // Add the partial products into the top row and into the difference of
  // the rows, both straight from the partial products.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic [1:0][ROW_DIFF_W-1:0] row;
      for (int r = 0; r < 2; r++) begin
        hpart_t lo;
        hpart_t hi;
        lo = hpart_lo_r[r];
        hi = hpart_hi_r[r];
        row[r] = $signed(ROW_DIFF_W'({hbase_r[r], WEIGHT_W'(0)})) + ROW_DIFF_W'(lo) +
            (ROW_DIFF_W'(hi) <<< WGT_LO_W);
      end
      row_r <= ROW_W'(row[0]);
      row_diff_r <= $signed(row[1]) - $signed(row[0]);
    end
  end

  // partial products of fy (row 1 - row 0)
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      vbase_r <= row_r;
      vpart_lo_r <= VPART_W'($signed({1'b0, i_fy[WGT_LO_W-1:0]}) * row_diff_r);
      vpart_hi_r <= VPART_W'($signed({1'b0, i_fy[WEIGHT_W-1:WGT_LO_W]}) * row_diff_r);
    end
  end

  // add and round to four fraction bits
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      logic signed [FSUM_W-1:0] sum;
      sum = $signed(FSUM_W'({vbase_r, WEIGHT_W'(0)})) + FSUM_W'(vpart_lo_r) +
          (FSUM_W'(vpart_hi_r) <<< WGT_LO_W) + FSUM_W'(1 << (FILT_SHIFT - 1));
      filt_r <= FCH_W'(sum >>> FILT_SHIFT);
    end
  end

  assign o_filt = filt_r;

endmodule
