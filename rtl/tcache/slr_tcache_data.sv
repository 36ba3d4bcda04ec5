// Texel cache data banks

module slr_tcache_data
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_fill_valid,
    input  fill_wr_t                                       i_fill,
    input  logic     [TC_BANKS-1:0]                        i_re,
    input  logic     [TC_BANKS-1:0][LINE_W-1:0]            i_raddr,
    output logic     [TC_BANKS-1:0][       1:0][ROW_W-1:0] o_rdata
);

  // keep one RAM per bank and texel row
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_bank
    for (genvar r = 0; r < 2; r++) begin : g_row
      slr_ram_1r1w #(
          .DEPTH(BANK_LINES),
          .WIDTH(ROW_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (i_fill_valid && (int'(i_fill.bank) == b) && (int'(i_fill.row) == r)),
          .i_waddr(i_fill.line),
          .i_wdata(i_fill.data),
          .i_re   (i_re[b]),
          .i_raddr(i_raddr[b]),
          .o_rdata(o_rdata[b][r])
      );
    end
  end

endmodule
