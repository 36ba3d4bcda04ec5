// APB4 master BFM

package slr_apb_pkg;

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [2:0]  prot;
    bit          expect_err;
    bit          check;
    logic [31:0] expected;
    logic [31:0] mask;
  } request_t;

  // Request queue of the BFM. Its methods stay out of line in Verilator, which
  // keeps a test with hundreds of register writes quick to compile.
  class request_queue;
    request_t    requests[$];
    int unsigned issued = 0;
    int unsigned completed = 0;

    function void post(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                       logic [2:0] prot, bit expect_err, bit check, logic [31:0] expected,
                       logic [31:0] mask);
      request_t req;
      req.write = write;
      req.addr = addr;
      req.data = data;
      req.strb = strb;
      req.prot = prot;
      req.expect_err = expect_err;
      req.check = check;
      req.expected = expected;
      req.mask = mask;
      issued++;
      requests.push_back(req);
    endfunction
  endclass

endpackage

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

  typedef enum int {
    S_IDLE,
    S_SETUP,
    S_ACCESS
  } state_e;

  int unsigned     errors = 0;
  int unsigned     aborted = 0;
  int unsigned     max_wait = 16;
  longint unsigned last_done_cycle = 0;
  longint unsigned cycle = 0;
  bit              verbose = 1'b0;

  slr_apb_pkg::request_queue queue = new;
  logic [31:0]     last_rdata = '0;
  state_e          state = S_IDLE;
  int              waits = 0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  function automatic void drive_setup(slr_apb_pkg::request_t req);
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= req.write;
    o_paddr <= req.addr;
    o_pwdata <= req.write ? req.data : 32'h0;
    o_pstrb <= req.write ? req.strb : 4'h0;
    o_pprot <= req.prot;
  endfunction

  function automatic void finish(slr_apb_pkg::request_t req);
    last_rdata = i_prdata;
    if (waits != 0) begin
      $display("ERROR apb: %0d wait cycles at addr 0x%04h, expected none", waits, req.addr);
      errors++;
    end
    if (i_pslverr !== req.expect_err) begin
      $display("ERROR apb: %s 0x%04h data 0x%08h prot %03b PSLVERR %b, expected %b",
               req.write ? "write" : "read", req.addr, req.write ? req.data : i_prdata, req.prot,
               i_pslverr, req.expect_err);
      errors++;
    end
    if (req.expect_err && !req.write && i_prdata !== 32'h0) begin
      $display("ERROR apb: failed read of 0x%04h returned 0x%08h, expected 0", req.addr,
               i_prdata);
      errors++;
    end
    if (req.check && (i_prdata & req.mask) !== (req.expected & req.mask)) begin
      $display("ERROR apb: read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", req.addr,
               i_prdata, req.expected, req.mask);
      errors++;
    end
    if (verbose) begin
      $display("apb %s 0x%04h = 0x%08h err %b", req.write ? "wr" : "rd", req.addr,
               req.write ? req.data : i_prdata, i_pslverr);
    end
    last_done_cycle = cycle;
  endfunction

  // Requests queued before a clock edge start their setup phase at that edge,
  // and back-to-back requests follow each access phase without an idle cycle.
  always @(posedge i_clk) begin
    cycle++;

    // Reset ends a transfer in progress without a response, and queued
    // requests wait until the first cycle after reset.
    if (!i_rst_n) begin
      if (state != S_IDLE) begin
        $display("apb: reset cuts the access to 0x%04h", queue.requests[0].addr);
        void'(queue.requests.pop_front());
        queue.completed++;
        aborted++;
        last_rdata = 32'hDEAD_BEEF;
      end
      state = S_IDLE;
      o_psel <= 1'b0;
      o_penable <= 1'b0;
    end else begin
      case (state)
        S_SETUP: begin
          o_penable <= 1'b1;
          state = S_ACCESS;
          waits = 0;
        end
        S_ACCESS: begin
          if (i_pready) begin
            finish(queue.requests[0]);
            void'(queue.requests.pop_front());
            queue.completed++;
            state = S_IDLE;
          end else begin
            waits++;
            if (waits > max_wait) begin
              $display("ERROR apb: no PREADY within %0d cycles at addr 0x%04h", max_wait,
                       queue.requests[0].addr);
              errors++;
              void'(queue.requests.pop_front());
              last_rdata = 32'hDEAD_BEEF;
              queue.completed++;
              state = S_IDLE;
            end
          end
        end
        default: ;
      endcase
      if (state == S_IDLE) begin
        if (queue.requests.size() != 0) begin
          drive_setup(queue.requests[0]);
          state = S_SETUP;
        end else begin
          o_psel <= 1'b0;
          o_penable <= 1'b0;
        end
      end
    end
  end

  // Queue a write and return at once. Requests run in order, so a later read
  // or flush waits for it.
  function automatic void post_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb = 4'hF,
                                     input logic [2:0] prot = 3'b001,
                                     input bit expect_err = 1'b0);
    queue.post(1'b1, addr, data, strb, prot, expect_err, 1'b0, 32'h0, 32'h0);
  endfunction

  // Queue a read that is compared under a mask when it completes.
  function automatic void post_read_check(input logic [15:0] addr, input logic [31:0] expected,
                                          input logic [31:0] mask = 32'hFFFF_FFFF,
                                          input logic [2:0] prot = 3'b001,
                                          input string what = "");
    if (verbose) begin
      $display("apb: queued check of %s", what);
    end
    queue.post(1'b0, addr, 32'h0, 4'h0, prot, 1'b0, 1'b1, expected, mask);
  endfunction

  task automatic flush();
    while (queue.completed != queue.issued) @(posedge i_clk);
  endtask

  // Queue a transfer away from the clock edge and wait for its end.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot, input bit expect_err,
                          output logic [31:0] rdata);
    int unsigned ticket;
    @(negedge i_clk);
    ticket = queue.issued;
    queue.post(write, addr, wdata, strb, prot, expect_err, 1'b0, 32'h0, 32'h0);
    while (queue.completed <= ticket) @(posedge i_clk);
    rdata = last_rdata;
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
