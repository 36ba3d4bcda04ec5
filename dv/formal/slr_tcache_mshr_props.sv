// MSHR fill ownership properties

module slr_tcache_mshr_props
  import slr_pkg::*;
  import slr_tcache_pkg::*;
#(
    parameter  int MSHRS   = TC_MSHRS,
    parameter  int GROUPS  = MSHR_GROUPS,
    localparam int ENTRY_W = $clog2(MSHRS)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic        [NUM_CTX-1:0]              i_ctx_halted,
    input logic        [ GROUPS-1:0]              taken,
    input logic        [ GROUPS-1:0][ENTRY_W-1:0] taken_mshr,
    input logic        [  MSHRS-1:0]              busy_r,
    input logic        [  MSHRS-1:0]              pend0_r,
    input logic        [  MSHRS-1:0]              pend1_r,
    input mshr_alloc_t [  MSHRS-1:0]              info_r,
    input logic                                   pick_valid,
    input logic        [ENTRY_W-1:0]              pick,
    input logic                                   pick_row,
    input logic                                   o_rd_req_valid,
    input logic                                   i_rd_req_ready,
    input rd_req_t                                o_rd_req,
    input logic                                   o_fill_valid,
    input logic        [ENTRY_W-1:0]              rsp_mshr,
    input logic                                   rsp_row,
    input logic                                   o_done_valid
);

  logic [  MSHRS-1:0][1:0] queued_r;
  logic [  MSHRS-1:0][1:0] sent_r;
  logic [  MSHRS-1:0][1:0] filled_r;
  logic [  MSHRS-1:0]      alloc;
  logic [  MSHRS-1:0]      halt_free;
  logic                    send;
  logic                    send_live;
  logic [ENTRY_W-1:0]      send_mshr;
  logic                    send_row;

  // decode allocations, halts and sends
  always_comb begin
    alloc = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (taken[g]) begin
        alloc[taken_mshr[g]] = 1'b1;
      end
    end
    for (int m = 0; m < MSHRS; m++) begin
      halt_free[m] = busy_r[m] && i_ctx_halted[info_r[m].ctx];
    end
  end

  assign send = o_rd_req_valid && i_rd_req_ready;
  assign send_live = send && !i_ctx_halted[o_rd_req.ctx];
  assign send_mshr = o_rd_req.tag[ENTRY_W:1];
  assign send_row = o_rd_req.tag[0];

  // A read picked for a halted context's entry is still sent, because the
  // entry may already belong to another context. Only live sends are tracked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      sent_r   <= '0;
      filled_r <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        for (int r = 0; r < 2; r++) begin
          logic queued;
          logic sent;
          logic filled;

          queued = queued_r[m][r];
          sent   = sent_r[m][r];
          filled = filled_r[m][r];
          if (pick_valid && (int'(pick) == m) && (int'(pick_row) == r)) begin
            queued = 1'b1;
          end
          if (send_live && (int'(send_mshr) == m) && (int'(send_row) == r)) begin
            queued = 1'b0;
            sent   = 1'b1;
          end
          if (o_fill_valid && (int'(rsp_mshr) == m) && (int'(rsp_row) == r)) begin
            sent   = 1'b0;
            filled = 1'b1;
          end
          if (halt_free[m]) begin
            queued = 1'b0;
            sent   = 1'b0;
          end
          if (alloc[m]) begin
            filled = 1'b0;
          end
          queued_r[m][r] <= queued;
          sent_r[m][r]   <= sent;
          filled_r[m][r] <= filled;
        end
      end
    end
  end

  // count the states of each expected row
  logic [MSHRS-1:0][1:0] one_state;
  logic [MSHRS-1:0]      idle_clean;
  logic [MSHRS-1:0]      done_owed;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      logic [1:0] pend;
      pend = {pend1_r[m], pend0_r[m]};
      for (int r = 0; r < 2; r++) begin
        int states;
        states = int'(pend[r]) + int'(queued_r[m][r]) + int'(sent_r[m][r]) + int'(filled_r[m][r]);
        if (r == 1 && !info_r[m].row1) begin
          one_state[m][r] = (states == 0);
        end else begin
          one_state[m][r] = (states == 1);
        end
      end
      idle_clean[m] = (pend == '0) && (queued_r[m] == '0) && (sent_r[m] == '0);
      done_owed[m]  = filled_r[m][0] && (filled_r[m][1] || !info_r[m].row1);
    end
  end

  // check every fill against the read that asked for it
  a_fill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fill_valid || busy_r[rsp_mshr]);
  a_fill_row_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_fill_valid || !rsp_row || info_r[rsp_mshr].row1);
  a_fill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_fill_valid || !filled_r[rsp_mshr][rsp_row]);
  a_fill_was_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_fill_valid || sent_r[rsp_mshr][rsp_row]);

  // check that an entry is freed once, after its last row
  a_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_done_valid || filled_r[rsp_mshr][!rsp_row] || !info_r[rsp_mshr].row1);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_done_valid || busy_r[rsp_mshr]);

  // check each live send against its entry
  a_send_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !send_live || queued_r[send_mshr][send_row]);
  a_send_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !send_live || (busy_r[send_mshr] && (info_r[send_mshr].ctx == o_rd_req.ctx)));

  for (genvar m = 0; m < MSHRS; m++) begin : g_entry
    a_row0_one_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy_r[m] || halt_free[m] || one_state[m][0]);
    a_row1_one_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy_r[m] || halt_free[m] || one_state[m][1]);
    a_free_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[m] || idle_clean[m]);
    a_filled_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r[m] || !done_owed[m]);
    a_pick_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(pick_valid && (int'(pick) == m)) || (busy_r[m] && !halt_free[m]));
  end

endmodule
