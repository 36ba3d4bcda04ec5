// Carry-save adder tree

module slr_xform_csa
  import slr_xform_pkg::*;
#(
    parameter int ROWS = 3
) (
    input  sum_t [ROWS-1:0] i_rows,
    output csa_t            o_sum
);

  if (ROWS == 2) begin : g_last
    assign o_sum.sum   = i_rows[0];
    assign o_sum.carry = i_rows[1];
  end else begin : g_level
    localparam int GROUPS = ROWS / 3;
    localparam int NEXT = tree_rows(ROWS, 1);

    sum_t [NEXT-1:0] next_rows;

    // Add the rows three at a time and pass on the one or two left over. A
    // carry out of the top bit is dropped, as every sum is modular.
    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        sum_t a;
        sum_t b;
        sum_t c;
        a = i_rows[3*g];
        b = i_rows[3*g+1];
        c = i_rows[3*g+2];
        next_rows[2*g] = a ^ b ^ c;
        next_rows[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int r = 0; r < ROWS % 3; r++) begin
        next_rows[2*GROUPS+r] = i_rows[3*GROUPS+r];
      end
    end

    slr_xform_csa #(
        .ROWS(NEXT)
    ) u_next (
        .i_rows(next_rows),
        .o_sum (o_sum)
    );
  end

`ifndef SYNTHESIS
  if (ROWS < 2) begin : g_rows_check
    $error("slr_xform_csa needs at least two rows");
  end
`endif

endmodule
