// Fault capture and containment

module slr_fault
  import slr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the microsecond length is taken from the global configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_cfg_t    [NUM_CTX-1:0] i_ctx_cfg,
    input  logic                      i_rd_err_valid,
    input  bus_err_t                  i_rd_err,
    input  logic                      i_wr_err_valid,
    input  bus_err_t                  i_wr_err,
    input  logic                      i_desc_err_valid,
    input  desc_err_t                 i_desc_err,
    input  logic        [NUM_CTX-1:0] i_rd_busy,
    input  logic        [NUM_CTX-1:0] i_rd_progress,
    input  logic        [NUM_CTX-1:0] i_job_running,
    input  logic        [NUM_CTX-1:0] i_job_progress,
    input  logic        [NUM_CTX-1:0] i_ctx_clear,
    output logic        [NUM_CTX-1:0] o_ctx_halted,
    output fault_info_t [NUM_CTX-1:0] o_fault_info,
    output logic        [NUM_CTX-1:0] o_fault_evt
);

  localparam int NUM_WATCHDOGS = 2;
  localparam int WD_READ = 0;
  localparam int WD_JOB = 1;

  logic        [NUM_CTX-1:0]                    halted_r;
  fault_info_t [NUM_CTX-1:0]                    info_r;
  logic        [NUM_CTX-1:0]                    evt_r;
  logic        [NUM_CTX-1:0]                    halt_kept;
  logic        [NUM_CTX-1:0]                    rd_hit;
  logic        [NUM_CTX-1:0]                    wr_hit;
  logic        [NUM_CTX-1:0]                    desc_hit;
  logic        [NUM_CTX-1:0][NUM_WATCHDOGS-1:0] wd_expired;
  logic        [NUM_CTX-1:0]                    any_hit;
  fault_info_t [NUM_CTX-1:0]                    first;
  logic                                         rd_is_error;
  logic                                         wr_is_error;
  logic                                         desc_is_error;

  // bus responses that count as faults
  assign rd_is_error = i_rd_err_valid &&
      (i_rd_err.resp == AXI_RESP_SLVERR || i_rd_err.resp == AXI_RESP_DECERR);
  assign wr_is_error = i_wr_err_valid &&
      (i_wr_err.resp == AXI_RESP_SLVERR || i_wr_err.resp == AXI_RESP_DECERR);

  // A failed descriptor fetch arrives on the read error port as a read
  // fault, so only the five checked descriptor errors are taken here.
  assign desc_is_error = i_desc_err_valid && i_desc_err.code >= DESC_ERR_KIND &&
      i_desc_err.code <= DESC_ERR_FORMAT;

  // watchdogs
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_wd
    logic [NUM_WATCHDOGS-1:0] active;
    logic [NUM_WATCHDOGS-1:0] progress;

    assign active[WD_READ] = i_rd_busy[c];
    assign progress[WD_READ] = i_rd_progress[c];
    assign active[WD_JOB] = i_job_running[c];
    assign progress[WD_JOB] = i_job_progress[c];

    for (genvar w = 0; w < NUM_WATCHDOGS; w++) begin : g_kind
      slr_fault_watchdog u_watchdog (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_restart      (halted_r[c] || i_ctx_clear[c] || !active[w] || progress[w]),
          .i_cycles_per_us(i_glb.cycles_per_us),
          .i_limit_us     (i_ctx_cfg[c].watchdog_us),
          .o_expired      (wd_expired[c][w])
      );
    end
  end

  // first fault by priority: read, write, descriptor, read watchdog, job watchdog
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_hit[c] = rd_is_error && i_rd_err.ctx == c[CTX_W-1:0];
      wr_hit[c] = wr_is_error && i_wr_err.ctx == c[CTX_W-1:0];
      desc_hit[c] = desc_is_error && i_desc_err.ctx == c[CTX_W-1:0];
      any_hit[c] = rd_hit[c] || wr_hit[c] || desc_hit[c] || |wd_expired[c];
      first[c] = '{code: FAULT_NONE, desc: DESC_ERR_NONE, addr: '0};
      if (rd_hit[c]) begin
        first[c].code = (i_rd_err.resp == AXI_RESP_SLVERR) ? FAULT_RD_SLVERR : FAULT_RD_DECERR;
        first[c].addr = i_rd_err.addr;
      end else if (wr_hit[c]) begin
        first[c].code = (i_wr_err.resp == AXI_RESP_SLVERR) ? FAULT_WR_SLVERR : FAULT_WR_DECERR;
        first[c].addr = i_wr_err.addr;
      end else if (desc_hit[c]) begin
        first[c].code = FAULT_DESC;
        first[c].desc = i_desc_err.code;
      end else if (wd_expired[c][WD_READ]) begin
        first[c].code = FAULT_WD_READ;
      end else if (wd_expired[c][WD_JOB]) begin
        first[c].code = FAULT_WD_JOB;
      end
    end
  end

  // Let the context clear win over a fault in the same cycle, because that
  // fault belongs to work from before the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r <= '0;
      info_r <= '0;
      evt_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        evt_r[c] <= 1'b0;
        if (i_ctx_clear[c]) begin
          halted_r[c] <= 1'b0;
          info_r[c]   <= '0;
        end else if (!halted_r[c] && any_hit[c]) begin
          halted_r[c] <= 1'b1;
          info_r[c] <= first[c];
          evt_r[c] <= 1'b1;
        end
      end
    end
  end

  assign halt_kept = halted_r & ~i_ctx_clear;
  assign o_ctx_halted = halted_r;
  assign o_fault_info = info_r;
  assign o_fault_evt = evt_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    a_halt_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_kept[c] |=> halted_r[c]);
    a_record_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_kept[c] |=> $stable(info_r[c]));
    a_evt_when_halted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_r[c] |-> halted_r[c]);
    a_evt_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_r[c] |-> !$past(halted_r[c]));
    a_code_when_halted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      halted_r[c] == (info_r[c].code != FAULT_NONE));
  end
`endif

endmodule
