// Double-banked shadow copy

module slr_csr_bank #(
    parameter int WIDTH = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [WIDTH-1:0]            i_shadow,
    input  logic                        i_commit,
    input  logic                        i_flip,
    output logic [      1:0][WIDTH-1:0] o_set,
    output logic                        o_bank,
    output logic                        o_pending
);

  logic [1:0][WIDTH-1:0] set_r;
  logic                  bank_r;
  logic                  pending_r;

  // Copy the shadow as it stood before this cycle's write, and keep a
  // request that lands in the flip cycle pending for the next boundary.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= '0;
      bank_r <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (i_flip) begin
        set_r[!bank_r] <= i_shadow;
        bank_r <= !bank_r;
      end
      pending_r <= (pending_r && !i_flip) || i_commit;
    end
  end

  assign o_set = set_r;
  assign o_bank = bank_r;
  assign o_pending = pending_r;

`ifndef SYNTHESIS
  a_flip_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> pending_r);
  a_flip_toggles_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |=> bank_r != $past(bank_r));
  a_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flip |=> $stable(bank_r));
  a_set_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flip |=> $stable(set_r));
`endif

endmodule
