// Watchdog cover points

module slr_cov_fault
  import slr_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [NUM_CTX-1:0][1:0]       i_expired
);

  logic [NUM_CTX-1:0] read_expired;
  logic [NUM_CTX-1:0] job_expired;

  // split the read and job watchdogs
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      read_expired[c] = i_expired[c][0];
      job_expired[c]  = i_expired[c][1];
    end
  end

  c_watchdog_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_expired != '0);

  c_watchdog_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_expired != '0);

endmodule
