// Surface-key sweep requester

module slr_csr_sweep
  import slr_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [NUM_SLOTS_BIND-1:0]           i_want,
    input  logic [NUM_SLOTS_BIND-1:0][     7:0] i_key,
    output logic                                o_sweep_valid,
    output logic [               7:0]           o_sweep_key,
    input  logic                                i_sweep_ready,
    input  logic                                i_sweep_done,
    output logic                                o_done,
    output logic [               7:0]           o_done_key
);

  localparam int SLOT_W = $clog2(NUM_SLOTS_BIND);

  typedef enum logic [1:0] {
    SWEEP_IDLE = 2'd0,
    SWEEP_ASK  = 2'd1,
    SWEEP_WAIT = 2'd2
  } sweep_state_e;

  sweep_state_e              state_r;
  logic         [       7:0] key_r;
  logic         [SLOT_W-1:0] next_r;
  logic                      found;
  logic         [SLOT_W-1:0] pick;

  // take the first wanting slot from the round-robin pointer on
  always_comb begin
    found = 1'b0;
    pick  = next_r;
    for (int k = 0; k < NUM_SLOTS_BIND; k++) begin
      logic [SLOT_W-1:0] slot;
      slot = next_r + SLOT_W'(k);
      if (!found && i_want[slot]) begin
        found = 1'b1;
        pick  = slot;
      end
    end
  end

  // one sweep at a time: ask, then wait for the answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SWEEP_IDLE;
      key_r <= '0;
      next_r <= '0;
    end else begin
      case (state_r)
        SWEEP_IDLE: begin
          if (found) begin
            state_r <= SWEEP_ASK;
            key_r <= i_key[pick];
            next_r <= pick + 1'b1;
          end
        end
        SWEEP_ASK: begin
          if (i_sweep_ready) begin
            state_r <= i_sweep_done ? SWEEP_IDLE : SWEEP_WAIT;
          end
        end
        SWEEP_WAIT: begin
          if (i_sweep_done) begin
            state_r <= SWEEP_IDLE;
          end
        end
        default: state_r <= SWEEP_IDLE;
      endcase
    end
  end

  assign o_sweep_valid = i_rst_n && (state_r == SWEEP_ASK);
  assign o_sweep_key = key_r;
  // an answer may come in the cycle the request is taken
  assign o_done = i_rst_n && i_sweep_done
                  && ((state_r == SWEEP_WAIT) || ((state_r == SWEEP_ASK) && i_sweep_ready));
  assign o_done_key = key_r;

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sweep_valid && !i_sweep_ready |=> o_sweep_valid && $stable(o_sweep_key));
  a_done_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_done |-> (state_r == SWEEP_WAIT) || ((state_r == SWEEP_ASK) && i_sweep_ready));
`endif

endmodule
