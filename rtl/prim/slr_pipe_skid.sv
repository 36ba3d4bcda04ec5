// Pipeline enable and output skid

module slr_pipe_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_stage_valid,
    input  logic             i_last_valid,
    input  logic [WIDTH-1:0] i_last_data,
    output logic             o_advance_nxt,
    output logic             o_advance,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic advance;
  logic advance_r;
  logic last_valid_nxt;
  logic skid_ready;
  logic skid_push;
  logic skid_full_nxt;
  logic skid_valid;

  // The skid ready comes from a flop, so no stage enable waits on the
  // ready of the next unit.
  assign advance = !i_last_valid || skid_ready;

  // Load the enable one cycle ahead from the next state of the last stage
  // and of the skid, so every stage runs on a registered copy. Users that
  // copy o_advance_nxt into their own flops must reset them to one.
  assign skid_push = i_last_valid && skid_ready;
  assign last_valid_nxt = advance ? i_stage_valid : i_last_valid;
  assign skid_full_nxt = (skid_valid && !i_ready && skid_push) || (!skid_ready && !i_ready);
  assign o_advance_nxt = !last_valid_nxt || !skid_full_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b1;
    end else begin
      advance_r <= o_advance_nxt;
    end
  end

  assign o_advance = advance_r;

  slr_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_last_valid),
      .o_ready(skid_ready),
      .i_data (i_last_data),
      .o_valid(skid_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  assign o_valid = skid_valid;

`ifndef SYNTHESIS
  a_advance_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r == advance);
  a_skid_takes_last_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_last_valid && advance) |-> skid_ready);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
`endif

endmodule
