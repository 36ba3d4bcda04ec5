// Texel footprint cover points

module slr_cov_tcache_pass
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_take,
    input logic                                     i_in_valid,
    input logic                                     i_valid,
    input logic                                     i_ready,
    input logic                                     i_last,
    input tap_t  [NUM_TEXELS-1:0]                   i_tap,
    input logic  [NUM_TEXELS-1:0][  TX_W-1:0]       i_tap_tx,
    input logic  [NUM_TEXELS-1:0][  TY_W-1:0]       i_tap_ty,
    input logic  [NUM_TEXELS-1:0][BANK_W-1:0]       i_tap_bank
);

  logic first_r;
  logic four_banks;
  logic two_lines;

  // mark the first pass of each slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (i_take) begin
      first_r <= i_in_valid;
    end else if (i_ready) begin
      first_r <= 1'b0;
    end
  end

  // look at each sample's 2x2 footprint on the first pass
  always_comb begin
    four_banks = 1'b0;
    two_lines  = 1'b0;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      logic all_need;
      logic split_x;
      logic split_y;
      logic [TC_BANKS-1:0] banks;

      all_need = 1'b1;
      banks = '0;
      for (int k = 0; k < NUM_TAPS; k++) begin
        all_need = all_need && i_tap[NUM_TAPS*s+k].need;
        banks[i_tap_bank[NUM_TAPS*s+k]] = 1'b1;
      end
      split_x = (i_tap_tx[NUM_TAPS*s] != i_tap_tx[NUM_TAPS*s+1]);
      split_y = (i_tap_ty[NUM_TAPS*s] != i_tap_ty[NUM_TAPS*s+2]);
      if (i_valid && first_r && all_need) begin
        if ($countones(banks) == NUM_TAPS) four_banks = 1'b1;
        if (split_x != split_y) two_lines = 1'b1;
      end
    end
  end

  c_foot_four_banks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) four_banks);

  c_foot_two_lines :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) two_lines);

  c_slot_second_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_ready && !i_last);

endmodule
