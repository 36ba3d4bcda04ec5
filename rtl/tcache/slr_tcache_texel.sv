// Texel cache texel select

module slr_tcache_texel
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic [TC_BANKS-1:0][1:0][ROW_W-1:0] i_rdata,
    input  logic [  BANK_W-1:0]                 i_bank,
    input  logic                                i_row,
    input  logic [  HALF_W-1:0]                 i_half,
    input  logic                                i_luma,
    output logic [ TEXEL_W-1:0]                 o_texel
);

  localparam int ROWS = 2 * TC_BANKS;
  localparam int WORDS = ROW_W / TEXEL_W;
  localparam int SAMPLE_W = TEXEL_W / 2;

  logic [   ROWS-1:0] row_sel;
  logic [  WORDS-1:0] word_sel;
  logic [  ROW_W-1:0] row;
  logic [TEXEL_W-1:0] word;

  // decode the row and the word
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      row_sel[r] = ({i_bank, i_row} == (BANK_W + 1)'(r));
    end
    for (int w = 0; w < WORDS; w++) begin
      word_sel[w] = (i_half[HALF_W-1:1] == (HALF_W - 1)'(w));
    end
  end

  // A texel is a word of its row, and a luma sample either half of one.
  // The row and the word go through AND-OR trees of one-hot selects, which
  // map to far fewer cells than multiplexer trees of the same width.
  always_comb begin
    row = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      for (int r = 0; r < 2; r++) begin
        row = row | (i_rdata[b][r] & {ROW_W{row_sel[2*b+r]}});
      end
    end
    word = '0;
    for (int w = 0; w < WORDS; w++) begin
      word = word | (row[w*TEXEL_W+:TEXEL_W] & {TEXEL_W{word_sel[w]}});
    end
  end

  // pick the half of a luma sample
  always_comb begin
    o_texel = word;
    if (i_luma) begin
      o_texel = {SAMPLE_W'(0), i_half[0] ? word[TEXEL_W-1:SAMPLE_W] : word[SAMPLE_W-1:0]};
    end
  end

endmodule
