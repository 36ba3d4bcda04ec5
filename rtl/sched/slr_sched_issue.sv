// Group queue and slot issue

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

  localparam int CNT_W = $clog2(GROUP_FIFO_DEPTH + 1);

  logic                         head_valid;
  cover_t                       head;
  logic                         pop;
  logic   [          CNT_W-1:0] queued;
  logic                         started_r;
  logic   [SLOTS_PER_GROUP-1:0] rest_r;
  logic   [SLOTS_PER_GROUP-1:0] rest;
  logic   [SLOTS_PER_GROUP-1:0] pick;
  logic   [SLOTS_PER_GROUP-1:0] rest_after;
  logic   [                1:0] layer;
  logic   [                1:0] quad;
  logic                         plane;
  logic                         mesh;
  logic                         background;
  logic                         last;
  logic                         load;
  slot_t                        slot_nxt;
  logic                         out_valid_r;
  slot_t                        out_slot_r;

  slr_fifo #(
      .DEPTH(GROUP_FIFO_DEPTH),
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

  // pick the lowest remaining slot of the head group, in layer, quad and plane order
  assign rest = started_r ? rest_r : head.slots;
  assign pick = rest & (~rest + 1'b1);
  assign rest_after = rest & ~pick;
  assign background = (head.slots == '0);
  assign last = background || (rest_after == '0);

  always_comb begin
    layer = '0;
    quad  = '0;
    plane = 1'b0;
    for (int k = 0; k < SLOTS_PER_GROUP; k++) begin
      if (pick[k]) begin
        layer = 2'(k / SLOTS_PER_LAYER);
        quad  = 2'((k % SLOTS_PER_LAYER) / 2);
        plane = 1'(k % 2);
      end
    end
  end

  assign mesh = !background && head.mesh[layer];

  // build the slot
  always_comb begin
    slot_nxt.be = head.group.be;
    slot_nxt.eye = head.group.eye;
    slot_nxt.x = head.group.x;
    slot_nxt.y = head.group.y;
    slot_nxt.layer = layer;
    slot_nxt.plane = plane;
    slot_nxt.group = !mesh;
    slot_nxt.quad = mesh ? quad : 2'd0;
    slot_nxt.live_quads = head.group.live_quads;
    slot_nxt.bg = background;
    slot_nxt.fill = background ? 1'b0 : head.fill[layer];
    slot_nxt.released = 1'b0;
    if (background) begin
      slot_nxt.mask = head.group.pix_mask;
    end else if (mesh) begin
      slot_nxt.mask = head.mask[layer] & (GROUP_PIX'({NUM_PIX{1'b1}}) << (NUM_PIX * int'(quad)));
    end else begin
      slot_nxt.mask = head.mask[layer];
    end
    if (head.group.be) begin
      slot_nxt.ctx = head.group.ctx;
    end else begin
      slot_nxt.ctx = background ? '0 : head.owner[layer];
    end
    slot_nxt.owner = background ? '0 : head.owner[layer];
    slot_nxt.scale = head.group.scale;
    slot_nxt.tag = head.group.tag;
    slot_nxt.first = !started_r;
    slot_nxt.last = last;
    slot_nxt.pose_bank = head.group.pose_bank;
    slot_nxt.bind_bank = head.group.bind_bank;
    slot_nxt.sof = head.group.sof;
    slot_nxt.eol = head.group.eol;
    slot_nxt.eof = head.group.eof;
    slot_nxt.skip = started_r ? '0 : head.group.skip;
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
  a_one_slot_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_pop_ends_group :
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queued) <= GROUP_FIFO_DEPTH);
`endif

endmodule
