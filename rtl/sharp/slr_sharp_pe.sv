// Sharpen processing element

module slr_sharp_pe
  import slr_pkg::*;
  import slr_sharp_pkg::*;
(
    input  logic                        i_clk,
    input  logic signed [          7:0] i_coef,
    input  logic        [COMP_CH_W-1:0] i_pixel,
    input  logic signed [    ACC_W-1:0] i_sum,
    output logic signed [    ACC_W-1:0] o_sum
);

  logic signed [COMP_CH_W+8:0] product;

  // multiply and add the partial sum from the left
  assign product = (COMP_CH_W + 9)'(i_coef) * $signed({1'b0, i_pixel});

  always_ff @(posedge i_clk) begin
    o_sum <= i_sum + ACC_W'(product);
  end

endmodule
