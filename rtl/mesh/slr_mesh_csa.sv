// Mesh carry-save adder tree

module slr_mesh_csa #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] i_rows,
    output logic [WIDTH-1:0]            o_sum,
    output logic [WIDTH-1:0]            o_carry
);

  if (ROWS == 2) begin : g_last
    assign o_sum   = i_rows[0];
    assign o_carry = i_rows[1];
  end else begin : g_level
    localparam int GROUPS = ROWS / 3;
    localparam int NEXT = 2 * GROUPS + ROWS % 3;

    logic [NEXT-1:0][WIDTH-1:0] next_rows;

    // Add the rows three at a time and pass on the one or two left over. A
    // carry out of the top bit is dropped, because every sum is modular.
    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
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

    slr_mesh_csa #(
        .ROWS (NEXT),
        .WIDTH(WIDTH)
    ) u_next (
        .i_rows (next_rows),
        .o_sum  (o_sum),
        .o_carry(o_carry)
    );
  end

`ifndef SYNTHESIS
  if (ROWS < 2) begin : g_rows_check
    $error("slr_mesh_csa needs at least two rows");
  end
`endif

endmodule
