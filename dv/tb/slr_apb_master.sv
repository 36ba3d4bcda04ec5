// APB4 master BFM

module slr_apb_master (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [15:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic [31:0] i_prdata,
  input  logic        i_pready,
  input  logic        i_pslverr
);

  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned max_wait = 16;
  longint unsigned last_done_cycle = 0;
  longint unsigned cycle = 0;
  bit verbose = 0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // Run one transfer starting with the setup phase in the current cycle. The
  // caller is expected to be right after a clock edge.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot, input bit expect_err,
                          output logic [31:0] rdata);
    int waits = 0;

    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? wdata : 32'h0;
    o_pstrb <= write ? strb : 4'h0;
    o_pprot <= prot;
    @(posedge i_clk);
    o_penable <= 1'b1;
    @(posedge i_clk);
    while (!i_pready) begin
      waits++;
      if (waits > max_wait) begin
        $display("ERROR apb: no PREADY within %0d cycles, addr 0x%04h", max_wait, addr);
        errors++;
        break;
      end
      @(posedge i_clk);
    end

    // The access phase is meant to be wait-free.
    if (waits != 0 && waits <= max_wait) begin
      $display("ERROR apb: %0d wait cycles at addr 0x%04h, expected none", waits, addr);
      errors++;
    end

    rdata = i_prdata;
    if (i_pslverr !== expect_err) begin
      $display("ERROR apb: %s 0x%04h data 0x%08h prot %03b PSLVERR %b, expected %b",
               write ? "write" : "read", addr, write ? wdata : i_prdata, prot, i_pslverr,
               expect_err);
      errors++;
    end
    if (expect_err && !write && i_prdata !== 32'h0) begin
      $display("ERROR apb: failed read of 0x%04h returned 0x%08h, expected 0", addr, i_prdata);
      errors++;
    end
    if (verbose) begin
      $display("apb %s 0x%04h = 0x%08h err %b", write ? "wr" : "rd", addr,
               write ? wdata : i_prdata, i_pslverr);
    end
    last_done_cycle = cycle;
    accesses++;
    o_psel <= 1'b0;
    o_penable <= 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b001,
                       input bit expect_err = 1'b0);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, prot, expect_err, unused);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      input logic [2:0] prot = 3'b001, input bit expect_err = 1'b0);
    transfer(1'b0, addr, 32'h0, 4'h0, prot, expect_err, data);
  endtask

  // Read and compare under a mask.
  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF,
                            input logic [2:0] prot = 3'b001, input string what = "");
    logic [31:0] data;
    read(addr, data, prot, 1'b0);
    if ((data & mask) !== (expected & mask)) begin
      $display("ERROR apb: %s read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
               data, expected, mask);
      errors++;
    end
  endtask

endmodule
