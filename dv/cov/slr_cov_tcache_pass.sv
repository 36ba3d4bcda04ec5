// Texel footprint cover points

module slr_cov_tcache_pass
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_take,
    input logic                                   i_in_valid,
    input logic                                   i_valid,
    input logic                                   i_ready,
    input logic                                   i_last,
    input logic [NUM_TEXELS-1:0]                  i_tap_need,
    input logic [NUM_TEXELS-1:0][TXH_W+TYH_W-1:0] i_tap_high,
    input logic [NUM_TEXELS-1:0][     BANK_W-1:0] i_tap_bank
);

  logic [NUM_TEXELS-1:0][TX_W-1:0] tap_tx;
  logic [NUM_TEXELS-1:0][TY_W-1:0] tap_ty;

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

  // rebuild the tile of each tap from its bank and its place in the bank
  always_comb begin
    for (int t = 0; t < NUM_TEXELS; t++) begin
      tap_tx[t] = {i_tap_high[t][TXH_W+TYH_W-1:TYH_W], i_tap_bank[t][3:2]};
      tap_ty[t] = {i_tap_high[t][TYH_W-1:0], i_tap_bank[t][1:0]};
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
        all_need = all_need && i_tap_need[NUM_TAPS*s+k];
        banks[i_tap_bank[NUM_TAPS*s+k]] = 1'b1;
      end
      split_x = (tap_tx[NUM_TAPS*s] != tap_tx[NUM_TAPS*s+1]);
      split_y = (tap_ty[NUM_TAPS*s] != tap_ty[NUM_TAPS*s+2]);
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
