// Texel cache output order reset-value miter

module slr_miter_tcache_out
  import slr_pkg::*;
  import slr_tcache_pkg::*;
(
    input logic                                                    i_clk,
    input logic                                                    i_rst_n,
    input logic        [   NUM_CTX-1:0]                            i_ctx_halted,
    input logic        [  NUM_EYES-1:0]                            i_lead_low,
    input logic        [   NUM_CTX-1:0]                            i_ctx_held,
    input logic        [   NUM_CTX-1:0]                            i_be_ready,
    input logic        [   NUM_CTX-1:0]                            i_way_blocked,
    input logic        [   NUM_CTX-1:0]                            i_aside_want,
    input logic        [NUM_QUEUES-1:0]                            i_head_valid,
    input qentry_t     [NUM_QUEUES-1:0]                            i_head,
    input qentry_t     [NUM_QUEUES-1:0]                            i_head_next,
    input line_state_e [  TC_BANKS-1:0][BANK_LINES-1:0]            i_line_state,
    input logic                                                    i_done_valid,
    input logic        [    BANK_W-1:0]                            i_done_bank,
    input logic        [    LINE_W-1:0]                            i_done_line,
    input logic        [  TC_BANKS-1:0][           1:0][ROW_W-1:0] i_rdata,
    input logic                                                    i_out_ready
);

  typedef struct packed {
    logic [NUM_CTX-1:0]              aside;
    logic [NUM_QUEUES-1:0]           pop;
    logic                            pop_be_end;
    logic [CTX_W-1:0]                pop_be_ctx;
    logic [TC_BANKS-1:0]             unpin;
    logic [TC_BANKS-1:0][LINE_W-1:0] unpin_line;
    logic [TC_BANKS-1:0]             re;
    logic [TC_BANKS-1:0][LINE_W-1:0] raddr;
    logic                            out_valid;
    tex_out_t                        out;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic   started_r = 1'b0;

  // both copies under one reset
  slr_tcache_out u_gold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_halted (i_ctx_halted),
      .i_lead_low   (i_lead_low),
      .i_ctx_held(i_ctx_held),
      .i_be_ready   (i_be_ready),
      .i_way_blocked(i_way_blocked),
      .i_aside_want (i_aside_want),
      .o_aside      (gold.aside),
      .i_head_valid (i_head_valid),
      .i_head       (i_head),
      .i_head_next  (i_head_next),
      .o_pop        (gold.pop),
      .o_pop_be_end (gold.pop_be_end),
      .o_pop_be_ctx (gold.pop_be_ctx),
      .i_line_state (i_line_state),
      .i_done_valid (i_done_valid),
      .i_done_bank  (i_done_bank),
      .i_done_line  (i_done_line),
      .o_unpin      (gold.unpin),
      .o_unpin_line (gold.unpin_line),
      .o_re         (gold.re),
      .o_raddr      (gold.raddr),
      .i_rdata      (i_rdata),
      .o_out_valid  (gold.out_valid),
      .i_out_ready  (i_out_ready),
      .o_out        (gold.out)
  );

  slr_tcache_out_gate u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_halted (i_ctx_halted),
      .i_lead_low   (i_lead_low),
      .i_ctx_held(i_ctx_held),
      .i_be_ready   (i_be_ready),
      .i_way_blocked(i_way_blocked),
      .i_aside_want (i_aside_want),
      .o_aside      (gate.aside),
      .i_head_valid (i_head_valid),
      .i_head       (i_head),
      .i_head_next  (i_head_next),
      .o_pop        (gate.pop),
      .o_pop_be_end (gate.pop_be_end),
      .o_pop_be_ctx (gate.pop_be_ctx),
      .i_line_state (i_line_state),
      .i_done_valid (i_done_valid),
      .i_done_bank  (i_done_bank),
      .i_done_line  (i_done_line),
      .o_unpin      (gate.unpin),
      .o_unpin_line (gate.unpin_line),
      .o_re         (gate.re),
      .o_raddr      (gate.raddr),
      .i_rdata      (i_rdata),
      .o_out_valid  (gate.out_valid),
      .i_out_ready  (i_out_ready),
      .o_out        (gate.out)
  );

  // start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // compare every output
  always_comb begin
    if (started_r) begin
      assert (gold == gate);
    end
  end

endmodule
