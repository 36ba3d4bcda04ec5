// ASAP7 register-file tile models

module fakeregfile_32x46 (
    input              wclk,
    input              wen_in,
    input      [4:0]   waddr_in,
    input      [45:0]  wdata_in,
    input      [45:0]  wmask_in,
    input              rclk,
    input              ren_in,
    input      [4:0]   raddr_in,
    output reg [45:0]  rdata_out
);

  reg [45:0] mem [0:31];

  // masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is registered and holds while ren_in is low. A read of the
  // address written on the same edge returns the old word, as the RAM
  // wrappers do in RTL.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input              wclk,
    input              wen_in,
    input      [5:0]   waddr_in,
    input      [63:0]  wdata_in,
    input      [63:0]  wmask_in,
    input              rclk,
    input              ren_in,
    input      [5:0]   raddr_in,
    output reg [63:0]  rdata_out
);

  reg [63:0] mem [0:63];

  // masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is registered and holds while ren_in is low. A read of the
  // address written on the same edge returns the old word, as the RAM
  // wrappers do in RTL.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    input              wclk,
    input              wen_in,
    input      [6:0]   waddr_in,
    input      [63:0]  wdata_in,
    input      [63:0]  wmask_in,
    input              rclk,
    input              ren_in,
    input      [6:0]   raddr_in,
    output reg [63:0]  rdata_out
);

  reg [63:0] mem [0:127];

  // masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is registered and holds while ren_in is low. A read of the
  // address written on the same edge returns the old word, as the RAM
  // wrappers do in RTL.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
