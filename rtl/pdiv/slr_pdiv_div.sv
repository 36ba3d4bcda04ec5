// Reciprocal divider

module slr_pdiv_div
  import slr_pkg::*;
  import slr_pdiv_pkg::*;
(
    input  logic               i_clk,
    // reset and valid feed the assertions only
    input  logic               i_rst_n,
    input  logic               i_en,
    input  logic               i_valid,
    input  logic [RECIP_W-1:0] i_divisor,
    output logic [RECIP_W-1:0] o_quotient
);

  logic signed [  REM_W-1:0] rem_r[DIV_STAGES];
  logic        [RECIP_W-1:0] div_r[DIV_STAGES];
  logic        [RECIP_W-1:0] quo_r[DIV_STAGES];

  // Pipelined non-restoring array divider after "Hardware Acceleration of 2D
  // Convolution Using Systolic Array", section 3.9.6 (Division Module), widened
  // to one row of controlled add/subtract cells per quotient bit. The dividend
  // is the constant 2^47 - 1, so every row shifts in a one.
  for (genvar row = 0; row < DIV_STAGES; row++) begin : g_row
    logic signed [  REM_W-1:0] rem_in;
    logic        [RECIP_W-1:0] div_in;
    logic        [RECIP_W-1:0] quo_in;
    logic                      subtract;
    logic        [  REM_W-1:0] operand;
    logic signed [  REM_W-1:0] rem_nxt;
    logic        [RECIP_W-1:0] quo_nxt;

    if (row == 0) begin : g_first
      assign rem_in = REM_INIT;
      assign div_in = i_divisor;
      assign quo_in = '0;
    end else begin : g_next
      assign rem_in = rem_r[row-1];
      assign div_in = div_r[row-1];
      assign quo_in = quo_r[row-1];
    end

    // subtract after a positive remainder, add after a negative one
    assign subtract = !rem_in[REM_W-1];
    assign operand  = {2'b00, div_in} ^ {REM_W{subtract}};
    assign rem_nxt  = {rem_in[REM_W-2:0], 1'b1} + operand + REM_W'(subtract);

    // row k gives quotient bit 23 - k
    always_comb begin
      quo_nxt = quo_in;
      quo_nxt[RECIP_W-1-row] = !rem_nxt[REM_W-1];
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rem_r[row] <= rem_nxt;
        div_r[row] <= div_in;
        quo_r[row] <= quo_nxt;
      end
    end
  end

  assign o_quotient = quo_r[DIV_STAGES-1];

`ifndef SYNTHESIS
  localparam logic [2*RECIP_W-1:0] DIVIDEND = {1'b0, {(2 * RECIP_W - 1) {1'b1}}};

  logic [DIV_STAGES-1:0] check_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else if (i_en) begin
      check_valid_r <= {check_valid_r[DIV_STAGES-2:0], i_valid};
    end
  end

  for (genvar row = 0; row < DIV_STAGES; row++) begin : g_check
    a_rem_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r[row] |-> (rem_r[row][REM_W-1] == rem_r[row][REM_W-2]));
  end

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_en && i_valid) |-> i_divisor[RECIP_W-1]);
  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_valid_r[DIV_STAGES-1] |->
      ((2 * RECIP_W)'(quo_r[DIV_STAGES-1]) * div_r[DIV_STAGES-1] <= DIVIDEND
       && ((2 * RECIP_W)'(quo_r[DIV_STAGES-1]) + 1) * div_r[DIV_STAGES-1] > DIVIDEND));
`endif

endmodule
