// Display banks and writeback captures of a shadow copy

module slr_csr_bank
  import slr_pkg::*;
#(
    parameter int WIDTH   = 8,
    parameter int ENTRIES = 4
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic [  ENTRIES-1:0][  WIDTH-1:0]                 i_shadow,
    input  logic [  ENTRIES-1:0]                              i_commit,
    input  logic [  ENTRIES-1:0]                              i_drop,
    input  logic                                              i_flip,
    input  logic                                              i_capture,
    input  logic [CAPTURE_W-1:0]                              i_capture_bank,
    output logic [SET_BANKS-1:0][ENTRIES-1:0][WIDTH-1:0]      o_set,
    output logic                                              o_bank,
    output logic [  ENTRIES-1:0]                              o_pending
);

  logic [SET_BANKS-1:0][ENTRIES-1:0][WIDTH-1:0] set_r;
  logic [SET_BANKS-1:0][ENTRIES-1:0][WIDTH-1:0] set_nxt;
  logic                                         bank_r;
  logic [  ENTRIES-1:0]                         pending_r;

  // Copy the pending entries of the shadow as it stood before this cycle's
  // write and carry the others over, so a commit only moves what was asked.
  always_comb begin
    set_nxt = set_r;
    if (i_flip) begin
      for (int n = 0; n < ENTRIES; n++) begin
        set_nxt[!bank_r][n] = pending_r[n] ? i_shadow[n] : set_r[bank_r][n];
      end
    end

    // a capture takes the active bank from before a flip in the same cycle
    if (i_capture) begin
      set_nxt[2+int'(i_capture_bank)] = set_r[bank_r];
    end

    // disable dropped entries in both display banks, the top bit being the enable
    for (int b = 0; b < 2; b++) begin
      for (int n = 0; n < ENTRIES; n++) begin
        if (i_drop[n]) begin
          set_nxt[b][n][WIDTH-1] = 1'b0;
        end
      end
    end
  end

  // A request that lands in the flip cycle stays pending for the next boundary.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= '0;
      bank_r <= 1'b0;
      pending_r <= '0;
    end else begin
      set_r <= set_nxt;
      if (i_flip) begin
        bank_r <= !bank_r;
      end
      pending_r <= ((pending_r & {ENTRIES{!i_flip}}) | i_commit) & ~i_drop;
    end
  end

  assign o_set = set_r;
  assign o_bank = bank_r;
  assign o_pending = pending_r;

`ifndef SYNTHESIS
  a_flip_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> (pending_r != '0));
  a_flip_toggles_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |=> bank_r != $past(bank_r));
  a_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flip |=> $stable(bank_r));
  a_display_set_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flip && (i_drop == '0) |=> $stable(set_r[1:0]));
  a_capture_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_capture |=> $stable(set_r[SET_BANKS-1:2]));
`endif

endmodule
