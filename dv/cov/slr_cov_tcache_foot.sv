// Chroma edge cover point

module slr_cov_tcache_foot
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_leave,
    input logic                             i_chroma,
    input logic                             i_odd_width,
    input logic [   LSIZE_W-1:0]            i_plane_w,
    input tap_t [NUM_TEXELS-1:0]            i_tap
);

  logic right_clamp;

  // find a chroma footprint whose right column folds onto the last one
  always_comb begin
    logic [TEXCOORD_W-1:0] last_column;

    last_column = TEXCOORD_W'(i_plane_w) - 1'b1;
    right_clamp = 1'b0;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      if (i_tap[NUM_TAPS*s+1].need && (i_tap[NUM_TAPS*s].i == last_column)
          && (i_tap[NUM_TAPS*s+1].i == last_column)) begin
        right_clamp = 1'b1;
      end
    end
  end

  c_chroma_right_edge_odd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_leave && i_chroma && i_odd_width && right_clamp);

endmodule
