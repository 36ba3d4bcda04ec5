// Microsecond watchdog

module slr_fault_watchdog (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_restart,
    input  logic [11:0] i_cycles_per_us,
    input  logic [15:0] i_limit_us,
    output logic        o_expired
);

  logic [11:0] cycle_r;
  logic [15:0] us_r;
  logic        us_tick;
  logic        enabled;

  assign enabled = i_limit_us != '0;
  assign us_tick = {1'b0, cycle_r} + 13'd1 >= {1'b0, i_cycles_per_us};

  // count whole microseconds without progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || !enabled) begin
      cycle_r <= '0;
      us_r <= '0;
    end else if (us_tick) begin
      cycle_r <= '0;
      if (us_r != '1) begin
        us_r <= us_r + 16'd1;
      end
    end else begin
      cycle_r <= cycle_r + 12'd1;
    end
  end

  assign o_expired = enabled && us_r >= i_limit_us;

`ifndef SYNTHESIS
  logic [11:0] cycles_per_us_q;

  always_ff @(posedge i_clk) begin
    cycles_per_us_q <= i_cycles_per_us;
  end

  a_cycle_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cycles_per_us == cycles_per_us_q && i_cycles_per_us != '0) |-> cycle_r < i_cycles_per_us);
`endif

endmodule
