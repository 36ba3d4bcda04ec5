// Display row pair grant bound

module slr_sched_props
  import slr_pkg::*;
#(
    parameter int GRANT_BOUND = 12
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [NUM_EYES-1:0][15:0] i_lines_consumed,
    input logic [NUM_EYES-1:0][15:0] produced,
    input logic [NUM_EYES-1:0]       rt_ok,
    input logic                      adv,
    input logic                      decide,
    input logic                      rt_pick,
    input logic                      rt_eye
);

  localparam int WAIT_W = $clog2(GRANT_BOUND + 2);

  logic signed [        15:0]             lead    [NUM_EYES];
  logic        [NUM_EYES-1:0]             waiting;
  logic        [NUM_EYES-1:0]             grant;
  logic        [NUM_EYES-1:0][WAIT_W-1:0] wait_r;

  // An eye waits with low slack while it may start a row pair and no other
  // eye that may start has less lead.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      lead[e]  = $signed(produced[e] - i_lines_consumed[e]);
      grant[e] = decide && rt_pick && (rt_eye == e[0]);
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      waiting[e] = rt_ok[e] && (!rt_ok[1-e] || (lead[e] <= lead[1-e]));
    end
  end

  // Count the walker steps an eye has waited without a grant. A cycle in
  // which the issue queue is full is not counted, because it waits on the
  // slot consumer rather than on the scheduler.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        if (!waiting[e] || grant[e]) begin
          wait_r[e] <= '0;
        end else if (adv && (int'(wait_r[e]) <= GRANT_BOUND)) begin
          wait_r[e] <= wait_r[e] + 1'b1;
        end
      end
    end
  end

  // check that a decision takes a waiting eye, and that a waiting eye is granted within the bound
  a_decide_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(decide && (waiting != '0)) || (rt_pick && waiting[rt_eye]));
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye
    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[e]) < GRANT_BOUND);
  end

endmodule
