// One-read one-write RAM wrapper

module slr_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // behavioural array, mapped to a macro by synthesis
  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // read data one cycle after the address, old data on a same-address write
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
  a_raddr_range : assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
`endif

endmodule
