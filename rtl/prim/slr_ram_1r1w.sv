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

  // Arrays over 4,096 bits become ASAP7 register-file tiles in the layout
  // build, because the flow refuses larger arrays in flops.
`ifdef SLR_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef SLR_ASAP7_MACROS
    localparam int TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_W = COLS * TILE_WIDTH;

    logic [ROW_W+TILE_ADDR_W-1:0]      waddr_ext;
    logic [ROW_W+TILE_ADDR_W-1:0]      raddr_ext;
    logic [ROW_W-1:0]                  rrow_r;
    logic [FULL_W-1:0]                 wdata_ext;
    logic [ROWS-1:0][FULL_W-1:0]       rdata_row;

    assign waddr_ext = (ROW_W + TILE_ADDR_W)'(i_waddr);
    assign raddr_ext = (ROW_W + TILE_ADDR_W)'(i_raddr);
    assign wdata_ext = FULL_W'(i_wdata);

    // hold the tile row of the last read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= raddr_ext[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = i_we && (waddr_ext[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W] == ROW_W'(r));
      assign row_re = i_re && (raddr_ext[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W] == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_ext[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_ext[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_ext[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign o_rdata = rdata_row[rrow_r][WIDTH-1:0];
`endif
  end else begin : g_flops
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
  end

`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
  a_raddr_range : assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
`endif

endmodule
