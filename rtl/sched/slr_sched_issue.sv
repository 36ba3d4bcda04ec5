// Quad queue and slot issue

module slr_sched_issue
  import slr_pkg::*;
  import slr_sched_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_push,
    output logic   o_ready,
    input  cover_t i_cover,
    output logic   o_slot_valid,
    input  logic   i_slot_ready,
    output slot_t  o_slot
);

  localparam int CNT_W = $clog2(QUAD_FIFO_DEPTH + 1);
  localparam int INDEX_W = $clog2(SLOTS_PER_QUAD);

  logic                        head_valid;
  cover_t                      head;
  logic                        pop;
  logic   [         CNT_W-1:0] queued;
  logic                        started_r;
  logic   [SLOTS_PER_QUAD-1:0] rest_r;
  logic   [SLOTS_PER_QUAD-1:0] rest;
  logic   [SLOTS_PER_QUAD-1:0] pick;
  logic   [SLOTS_PER_QUAD-1:0] rest_after;
  logic   [       INDEX_W-1:0] index;
  logic   [               1:0] layer;
  logic                        background;
  logic                        last;
  logic                        load;
  slot_t                       slot_nxt;
  logic                        out_valid_r;
  slot_t                       out_slot_r;

  slr_fifo #(
      .DEPTH(QUAD_FIFO_DEPTH),
      .WIDTH($bits(cover_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(o_ready),
      .i_data (i_cover),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head),
      .o_count(queued)
  );

  // pick the lowest remaining layer plane of the head quad
  assign rest = started_r ? rest_r : head.slots;
  assign pick = rest & (~rest + 1'b1);
  assign rest_after = rest & ~pick;
  assign background = (head.slots == '0);
  assign last = background || (rest_after == '0);

  always_comb begin
    index = '0;
    for (int k = SLOTS_PER_QUAD - 1; k >= 0; k--) begin
      if (pick[k]) begin
        index = INDEX_W'($unsigned(k));
      end
    end
  end

  assign layer = index[INDEX_W-1:1];

  // build the slot
  always_comb begin
    slot_nxt.be = head.quad.be;
    slot_nxt.eye = head.quad.eye;
    slot_nxt.x = head.quad.x;
    slot_nxt.y = head.quad.y;
    slot_nxt.layer = background ? 2'd0 : layer;
    slot_nxt.plane = background ? 1'b0 : index[0];
    slot_nxt.bg = background;
    slot_nxt.fill = background ? 1'b0 : head.fill[layer];
    slot_nxt.released = 1'b0;
    slot_nxt.mask = background ? head.quad.pix_mask : head.mask[layer];
    if (head.quad.be) begin
      slot_nxt.ctx = head.quad.ctx;
    end else begin
      slot_nxt.ctx = background ? '0 : head.owner[layer];
    end
    slot_nxt.scale = head.quad.scale;
    slot_nxt.tag = head.quad.tag;
    slot_nxt.first = !started_r;
    slot_nxt.last = last;
    slot_nxt.pose_bank = head.quad.pose_bank;
    slot_nxt.bind_bank = head.quad.bind_bank;
    slot_nxt.sof = head.quad.sof;
    slot_nxt.eol = head.quad.eol;
    slot_nxt.eof = head.quad.eof;
  end

  // i_slot_ready only enables the output register
  assign load = !out_valid_r || i_slot_ready;
  assign pop  = load && head_valid && last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      started_r <= 1'b0;
      rest_r <= '0;
    end else if (load) begin
      out_valid_r <= head_valid;
      if (head_valid) begin
        started_r <= !last;
        rest_r <= rest_after;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && head_valid) begin
      out_slot_r <= slot_nxt;
    end
  end

  assign o_slot_valid = out_valid_r && i_rst_n;
  assign o_slot = out_slot_r;

`ifndef SYNTHESIS
  a_one_plane_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_pop_ends_quad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> slot_nxt.last);
  a_slot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_slot_valid && !i_slot_ready) |=> (o_slot_valid && $stable(
      o_slot
  )));
  a_started_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started_r |-> head_valid && (rest_r != '0));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queued) <= QUAD_FIFO_DEPTH);
`endif

endmodule
