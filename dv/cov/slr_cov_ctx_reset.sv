// Context reset cover points

module slr_cov_ctx_reset
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [NUM_CTX-1:0]                   i_drain,
    input logic [NUM_CTX-1:0][OUT_CNT_W-1:0]    i_out_cnt,
    input logic                                 i_retire,
    input logic [  CTX_W-1:0]                   i_rsp_ctx
);

  logic [NUM_CTX-1:0] drain_r;
  logic [NUM_CTX-1:0] own_seen_r;
  logic [NUM_CTX-1:0] other_after_own_r;
  logic [NUM_CTX-1:0] shared_r;
  logic [NUM_CTX-1:0] start_shared;
  logic [NUM_CTX-1:0] interleaved;

  // note a reset that starts with reads of its own and of another context out
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic other_out;

      other_out = 1'b0;
      for (int o = 0; o < NUM_CTX; o++) begin
        if (o != c && i_out_cnt[o] != '0) other_out = 1'b1;
      end
      start_shared[c] = i_drain[c] && !drain_r[c] && (i_out_cnt[c] != '0) && other_out;
    end
  end

  // follow the responses during each drain: own, then another's, then own again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
      own_seen_r <= '0;
      other_after_own_r <= '0;
      shared_r <= '0;
    end else begin
      drain_r <= i_drain;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!i_drain[c]) begin
          shared_r[c] <= 1'b0;
        end else if (start_shared[c]) begin
          shared_r[c] <= 1'b1;
        end

        if (!i_drain[c]) begin
          own_seen_r[c] <= 1'b0;
          other_after_own_r[c] <= 1'b0;
        end else if (i_retire && int'(i_rsp_ctx) == c) begin
          own_seen_r[c] <= 1'b1;
        end else if (i_retire && own_seen_r[c]) begin
          other_after_own_r[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      interleaved[c] = i_drain[c] && other_after_own_r[c] && i_retire && (int'(i_rsp_ctx) == c);
    end
  end

  c_ctx_reset_reads_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_shared != '0);

  c_ctx_reset_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) interleaved != '0);

  // both in one drain
  c_ctx_reset_shared_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (interleaved & shared_r) != '0);

endmodule
