// Single-port RAM wrapper

module slr_ram_sp #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // behavioural array, mapped to a macro by synthesis
  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  // read data one cycle after the address; a write cycle returns nothing new
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_addr_range : assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
