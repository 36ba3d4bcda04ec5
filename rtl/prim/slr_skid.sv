// Two-entry skid buffer

module slr_skid #(
  parameter int WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  // ready depends only on registered state
  assign o_ready = !skid_valid_r && i_rst_n;
  assign o_valid = out_valid_r;
  assign o_data = out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || i_ready) begin
        out_valid_r <= skid_valid_r || i_valid;
      end
      if (out_valid_r && !i_ready && i_valid && o_ready) begin
        skid_valid_r <= 1'b1;
      end else if (i_ready) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  // move skid or input into the output stage
  always_ff @(posedge i_clk) begin
    if (!out_valid_r || i_ready) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (out_valid_r && !i_ready && i_valid && o_ready) begin
      skid_data_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
  a_skid_behind_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> out_valid_r);
`endif

endmodule
