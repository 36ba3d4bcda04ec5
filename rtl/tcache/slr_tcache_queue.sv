// Texel cache reorder queue

module slr_tcache_queue #(
    parameter  int DEPTH = 512,
    parameter  int WIDTH = 64,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_room,
    output logic             o_held,
    output logic             o_valid,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic [WIDTH-1:0] o_next
);

  localparam int BUF_DEPTH = 2;
  localparam int LAST = DEPTH - 1;

  logic [PTR_W-1:0] wptr_r;
  logic [PTR_W-1:0] rptr_r;
  logic [CNT_W-1:0] ram_count_r;
  logic [CNT_W-1:0] count_r;
  logic             read_r;
  logic             read;
  logic [WIDTH-1:0] ram_data;
  logic             head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic             next_valid_r;
  logic [WIDTH-1:0] next_r;
  logic             head_pop;
  logic [      1:0] buf_count;

  // keep entries in RAM and the head in flops
  assign o_room = (count_r != DEPTH[CNT_W-1:0]) && i_rst_n;
  assign o_held = (count_r != '0);
  assign read = (ram_count_r != '0)
      && ((int'(buf_count) + int'(read_r) - int'(i_pop && o_valid)) < BUF_DEPTH);

  slr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wptr_r),
      .i_wdata(i_data),
      .i_re   (read),
      .i_raddr(rptr_r),
      .o_rdata(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      rptr_r <= '0;
      ram_count_r <= '0;
      count_r <= '0;
      read_r <= 1'b0;
    end else begin
      read_r <= read;
      if (i_push) begin
        wptr_r <= (wptr_r == LAST[PTR_W-1:0]) ? '0 : wptr_r + 1'b1;
      end
      if (read) begin
        rptr_r <= (rptr_r == LAST[PTR_W-1:0]) ? '0 : rptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + CNT_W'(i_push) - CNT_W'(read);
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop && o_valid);
    end
  end

  // hold the head and the entry behind it in flops
  assign head_pop = i_pop && head_valid_r;
  assign buf_count = 2'(head_valid_r) + 2'(next_valid_r);
  assign o_valid = head_valid_r;
  assign o_data = head_r;

  // The entry that becomes the head after a pop, or when the buffer is
  // empty, is offered early so the output can check its lines a cycle ahead.
  assign o_next = next_valid_r ? next_r : ram_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      if (!head_valid_r || head_pop) begin
        head_valid_r <= next_valid_r || read_r;
        next_valid_r <= next_valid_r && read_r;
      end else if (read_r) begin
        next_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_valid_r || head_pop) begin
      head_r <= o_next;
    end
    if (read_r) begin
      next_r <= ram_data;
    end
  end

`ifndef SYNTHESIS
  // model the queue to check order and contents
  logic [WIDTH-1:0] model_q  [$];
  logic             order_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (i_pop && o_valid) begin
        void'(model_q.pop_front());
      end
      if (i_push) begin
        model_q.push_back(i_data);
      end
    end
  end

  always_comb begin
    order_ok = !o_valid || ((model_q.size() != 0) && (model_q[0] == o_data));
  end

  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);
  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r |-> (!next_valid_r || head_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
