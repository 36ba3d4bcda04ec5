// ASAP7 register-file tile models

module slr_gate_regfile #(
    parameter integer DEPTH = 32,
    parameter integer WIDTH = 46,
    parameter integer ADDR_W = 5
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg written = 1'b0;
  reg read = 1'b0;
  integer index;

  // write under the mask
  // An unknown enable or address spoils every word it could reach, where a
  // plain if would skip the write and keep the old word.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && ^waddr_in === 1'bx) begin
      for (index = 0; index < DEPTH; index = index + 1) mem[index] <= {WIDTH{1'bx}};
    end else if (wen_in !== 1'b0 && wen_in !== 1'b1) begin
      mem[waddr_in] <= {WIDTH{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is registered and holds while ren_in is low. A read of the
  // address written on the same edge returns the old word, as the RAM
  // wrappers do in RTL.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && ren_in !== 1'b1) begin
      rdata_out <= {WIDTH{1'bx}};
    end else if (ren_in) begin
      if (^raddr_in === 1'bx) rdata_out <= {WIDTH{1'bx}};
      else rdata_out <= mem[raddr_in];
    end
  end

  // count the tiles in use
  // The counts live in the unit replay bench, which fails a check whose
  // tiles stayed idle. A top-level build defines SLR_GATE_TOP, because
  // that bench is not there.
`ifndef SLR_GATE_TOP
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      slr_gate_replay.tile_writes = slr_gate_replay.tile_writes + 1;
      if (!written) slr_gate_replay.tiles_written = slr_gate_replay.tiles_written + 1;
      written = 1'b1;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      slr_gate_replay.tile_reads = slr_gate_replay.tile_reads + 1;
      if (!read) slr_gate_replay.tiles_read = slr_gate_replay.tiles_read + 1;
      read = 1'b1;
    end
  end
`endif

endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  slr_gate_regfile #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_tile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  slr_gate_regfile #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_tile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  slr_gate_regfile #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_tile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
