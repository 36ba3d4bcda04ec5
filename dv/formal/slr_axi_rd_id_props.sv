// Read ID properties

module slr_axi_rd_id_props
  import slr_pkg::*;
  import slr_axi_rd_pkg::*;
#(
    parameter int LIST_CNT_W = 7,
    parameter int LIST_DEPTH = 64,
    parameter int SEND_BOUND = NUM_CTX - 1
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input ctx_cfg_t [ NUM_CTX-1:0]                 ctx_cfg_r,
    input logic                                    issue,
    input logic     [   CTX_W-1:0]                 issue_ctx,
    input logic     [AXI_ID_W-1:0]                 issue_id,
    input logic                                    ar_free,
    input logic     [ NUM_CTX-1:0]                 q_valid,
    input logic     [ NUM_CTX-1:0]                 bucket_ok,
    input logic     [ NUM_CTX-1:0]                 cap_ok,
    input logic     [ NUM_IDS-1:0][LIST_CNT_W-1:0] id_cnt_r,
    input logic     [ NUM_IDS-1:0][     CTX_W-1:0] id_ctx_r,
    input logic     [ NUM_CTX-1:0][    LEND_W-1:0] share_r
);

  localparam int WAIT_W = $clog2(SEND_BOUND + 2);

  logic [     NUM_CTX-1:0][LEND_W-1:0] held;
  logic [LEND_W+CTX_W-1:0]             share_sum;
  logic [     NUM_CTX-1:0]             ready_rt;
  logic [     NUM_CTX-1:0][WAIT_W-1:0] wait_r;
  logic                                lend_new;

  // count the lendable IDs each context holds
  always_comb begin
    share_sum = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      held[c] = '0;
      for (int i = FIRST_LEND_ID; i < NUM_IDS; i++) begin
        held[c] = held[c] + LEND_W'((id_cnt_r[i] != '0) && (id_ctx_r[i] == CTX_W'(unsigned'(c))));
      end
      share_sum = share_sum + (LEND_W + CTX_W)'(share_r[c]);
    end
  end

  assign lend_new = issue && (int'(issue_id) >= FIRST_LEND_ID) && (id_cnt_r[issue_id] == '0);

  // Count the cycles in which a real-time head read could go on its
  // reserved ID and the AR register is free, but another read is issued.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ready_rt[c] = q_valid[c] && bucket_ok[c] && cap_ok[c] && !ctx_cfg_r[c].be_class
                    && (id_cnt_r[c] < LIST_CNT_W'(unsigned'(LIST_DEPTH)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!ready_rt[c] || (issue && (issue_ctx == CTX_W'(unsigned'(c))))) begin
          wait_r[c] <= '0;
        end else if (ar_free && (wait_r[c] <= WAIT_W'(unsigned'(SEND_BOUND)))) begin
          wait_r[c] <= wait_r[c] + 1'b1;
        end
      end
    end
  end

  // check that an ID with reads outstanding carries one context
  a_id_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !issue || (id_cnt_r[issue_id] == '0) || (id_ctx_r[issue_id] == issue_ctx));

  // check that reserved IDs are never lent and best-effort reads stay home
  a_reserved_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !issue || (int'(issue_id) >= FIRST_LEND_ID) || (issue_id == AXI_ID_W'(issue_ctx)));
  a_be_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !issue || !ctx_cfg_r[issue_ctx].be_class || (issue_id == AXI_ID_W'(issue_ctx)));

  // check the list depth and the shares
  a_id_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !issue || (id_cnt_r[issue_id] < LIST_CNT_W'(unsigned'(LIST_DEPTH))));
  a_shares_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    share_sum <= (LEND_W + CTX_W)'(unsigned'(NUM_LEND_IDS)));
  a_lend_within_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !lend_new || (held[issue_ctx] < share_r[issue_ctx]));

  // check that a ready real-time head read waits a bounded number of issues
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_send
    a_send_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_r[c] <= WAIT_W'(unsigned'(SEND_BOUND)));
  end

`ifdef FORMAL
  // reach lending, a shared split and a wait behind another context
  c_lend_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lend_new);
  c_lend_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && (int'(issue_id) >= FIRST_LEND_ID) && (id_cnt_r[issue_id] != '0));
  c_two_shares :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (share_r[0] != '0) && (share_r[1] != '0));
  c_send_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[0] == WAIT_W'(unsigned'(SEND_BOUND)));
`endif

endmodule
