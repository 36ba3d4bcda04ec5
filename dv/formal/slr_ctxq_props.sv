// Context reset drain bound

module slr_ctxq_props
  import slr_pkg::*;
#(
    parameter int DRAIN_BOUND = 10
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic      [NUM_CTX-1:0] i_ctx_reset_req,
    input logic      [NUM_CTX-1:0] i_sched_busy,
    input logic      [NUM_CTX-1:0] i_tcache_busy,
    input logic      [NUM_CTX-1:0] i_rd_busy,
    input logic      [NUM_CTX-1:0] i_wr_busy,
    input logic                    o_rd_req_valid,
    input logic                    i_rd_req_ready,
    input rd_req_t                 o_rd_req,
    input logic                    i_rd_rsp_valid,
    input rd_rsp_t                 i_rd_rsp,
    input logic      [NUM_CTX-1:0] o_reset_busy
);

  localparam int QUIET_W = $clog2(DRAIN_BOUND + 2);

  logic [NUM_CTX-1:0]              owed_r;
  logic [NUM_CTX-1:0]              event_now;
  logic [NUM_CTX-1:0][QUIET_W-1:0] quiet_r;

  // A drain event is a taken reset request, a busy flag of a unit, or a
  // descriptor read of the context that is requested and not yet answered.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      event_now[c] = (i_ctx_reset_req[c] && !o_reset_busy[c])
                     || i_sched_busy[c] || i_tcache_busy[c] || i_rd_busy[c] || i_wr_busy[c]
                     || owed_r[c] || (o_rd_req_valid && (int'(o_rd_req.ctx) == c));
    end
  end

  // track descriptor reads from request to last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (o_rd_req_valid && i_rd_req_ready && (int'(o_rd_req.ctx) == c)) begin
          owed_r[c] <= 1'b1;
        end else if (i_rd_rsp_valid && i_rd_rsp.last && (int'(i_rd_rsp.ctx) == c)) begin
          owed_r[c] <= 1'b0;
        end
      end
    end
  end

  // count the cycles since the last drain event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (event_now[c]) begin
          quiet_r[c] <= QUIET_W'(1);
        end else if (int'(quiet_r[c]) <= DRAIN_BOUND) begin
          quiet_r[c] <= quiet_r[c] + 1'b1;
        end
      end
    end
  end

  // check that a reset ends within the bound of its last drain event
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_drain_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_reset_busy[c] || (int'(quiet_r[c]) < DRAIN_BOUND));
  end

endmodule
