// Sharpen filter, one eye

module slr_sharp
  import slr_pkg::*;
  import slr_sharp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  sharp_cfg_t               i_cfg,
    input  logic       [COORD_W-1:0] i_width,
    input  logic       [COORD_W-1:0] i_height,
    input  logic                     i_in_valid,
    output logic                     o_in_ready,
    input  rt_quad_t                 i_in,
    output logic                     o_out_valid,
    input  logic                     i_out_ready,
    output sharp_out_t               o_out
);

  // frame settings
  sharp_cfg_t                                                          cfg_r;
  logic       [            COORD_W-1:0]                                width_r;
  logic       [            COORD_W-1:0]                                height_r;
  logic       [            COORD_W-1:0]                                width_eff;
  logic       [            COORD_W-1:0]                                height_eff;
  kernel_t                                                             kernel;
  logic       [                    3:0]                                shift;

  // source stage
  logic                                                                expect_sof_r;
  logic                                                                flush_r;
  logic       [            COORD_W-1:0]                                flush_x_r;
  logic       [            COORD_W-1:0]                                flush_y_r;
  logic                                                                skip_flush_r;
  logic                                                                skip_done_r;
  logic                                                                top_edge_r;
  logic       [            COORD_W-1:0]                                pair_y_r;
  logic                                                                skip_wait;
  logic                                                                skip_start;
  logic                                                                wr_bank_r;
  logic       [           CREDIT_W-1:0]                                credit_r;
  logic                                                                credit_ok;
  logic                                                                pipe_busy;
  logic                                                                in_take;
  logic                                                                flush_take;
  logic                                                                tok_valid;
  token_t                                                              tok;
  logic                                                                last_pair;
  lb_word_t                                                            lb_wdata;
  logic       [          LB_ADDR_W-1:0]                                lb_addr;
  logic       [                    1:0]                                lb_we;
  logic       [                    1:0]                                lb_re;
  logic       [                    1:0][LB_WORD_W-1:0]                 lb_rdata;

  // line buffer read stage
  logic                                                                s1_valid_r;
  token_t                                                              s1_tok_r;
  lb_word_t                                                            s1_quad_r;
  logic                                                                s1_bank_r;
  lb_word_t                                                            s1_lb;
  block_t                                                              s1_block;

  // window stage
  column_t                                                             prev_col_r;
  block_t                                                              cur_r;
  // the row flags of the held token are not used past the line buffer
  /* verilator lint_off UNUSEDSIGNAL */
  token_t                                                              cur_tok_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                cur_valid_r;
  logic                                                                emit;
  column_t                                                             left_col;
  column_t                                                             right_col;

  // array input
  logic                                                                s2_valid_r;
  logic       [           WIN_ROWS-1:0][ WIN_COLS-1:0][COMP_PIX_W-1:0] s2_win_r;
  beat_meta_t                                                          s2_meta_r;
  logic       [           WIN_ROWS-1:0][ WIN_COLS-1:0]                 win_prot;
  logic       [            NUM_PIX-1:0]                                beat_prot;

  // output queue
  logic                                                                arr_valid;
  logic                                                                arr_busy;
  sharp_out_t                                                          arr_beat;
  logic                                                                out_push_ready;
  logic                                                                out_fifo_valid;
  logic                                                                out_pop;
  logic       [$clog2(OUT_DEPTH+1)-1:0]                                out_count;

  // latch settings at the first quad of a frame
  assign width_eff  = expect_sof_r ? i_width : width_r;
  assign height_eff = expect_sof_r ? i_height : height_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
      width_r <= '0;
      height_r <= '0;
    end else if (in_take && expect_sof_r) begin
      cfg_r <= i_cfg;
      width_r <= i_width;
      height_r <= i_height;
    end
  end

  // pass-through is the unit kernel with no shift, which is exact
  always_comb begin
    kernel = '0;
    kernel[1][1] = 8'sd1;
    shift = '0;
    if (cfg_r.enable) begin
      kernel[0][0] = cfg_r.k00;
      kernel[0][1] = cfg_r.k01;
      kernel[0][2] = cfg_r.k02;
      kernel[1][0] = cfg_r.k10;
      kernel[1][1] = cfg_r.k11;
      kernel[1][2] = cfg_r.k12;
      kernel[2][0] = cfg_r.k20;
      kernel[2][1] = cfg_r.k21;
      kernel[2][2] = cfg_r.k22;
      shift = cfg_r.shift;
    end
  end

  // Hold the first quad of a frame until the array is empty, because the
  // kernel registers feed every stage of the array directly.
  assign pipe_busy = s1_valid_r || cur_valid_r || s2_valid_r || arr_busy;
  assign credit_ok = (credit_r < CREDIT_W'(OUT_DEPTH));
  // A quad that follows skipped row pairs waits while the held row is sent.
  assign skip_wait = i_in_valid && (i_in.skip != '0) && !skip_done_r;
  assign skip_start = i_rst_n && skip_wait && !flush_r;
  assign o_in_ready = i_rst_n && !flush_r && credit_ok && !(expect_sof_r && pipe_busy) && !skip_wait;
  assign in_take = i_in_valid && o_in_ready;
  assign flush_take = i_rst_n && flush_r && credit_ok;
  assign tok_valid = in_take || flush_take;

  // build the column token
  always_comb begin
    tok = '0;
    tok.flush = flush_r;
    tok.x = flush_r ? flush_x_r : i_in.x;
    tok.first_col = (tok.x == '0);
    tok.last_col = ({1'b0, tok.x} + (COORD_W + 1)'(2)) >= {1'b0, width_eff};
    // The flush beat carries the held row in the y-1 half: row H-1 with
    // y = H at a frame's end, or the row above a skip.
    if (flush_r) begin
      tok.y = skip_flush_r ? flush_y_r : height_r;
      tok.row_valid = 2'b01;
      tok.eof = tok.last_col && !skip_flush_r;
    end else begin
      tok.y = i_in.y;
      tok.first_row = (i_in.y == '0) || (i_in.skip != '0) || top_edge_r;
      tok.row_valid = tok.first_row ? 2'b10 : 2'b11;
      tok.skip = i_in.skip;
    end
  end

  assign last_pair = ({1'b0, i_in.y} + (COORD_W + 1)'(2) >= {1'b0, height_eff}) && tok.last_col;

  // frame sequencing, the last-row flush and the flush before a skip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_sof_r <= 1'b1;
      flush_r <= 1'b0;
      flush_x_r <= '0;
      flush_y_r <= '0;
      skip_flush_r <= 1'b0;
      skip_done_r <= 1'b0;
      top_edge_r <= 1'b0;
      pair_y_r <= '0;
      wr_bank_r <= 1'b0;
    end else begin
      if (in_take) begin
        expect_sof_r <= 1'b0;
        pair_y_r <= i_in.y;
        skip_done_r <= 1'b0;
        if (tok.last_col) begin
          wr_bank_r  <= !wr_bank_r;
          top_edge_r <= 1'b0;
        end else if (i_in.skip != '0) begin
          top_edge_r <= 1'b1;
        end
        if (last_pair) begin
          flush_r   <= 1'b1;
          flush_x_r <= '0;
        end
      end

      // send the held row before the first quad after a skip
      if (skip_start) begin
        flush_r <= 1'b1;
        flush_x_r <= '0;
        flush_y_r <= pair_y_r + COORD_W'(2);
        skip_flush_r <= 1'b1;
      end

      if (flush_take) begin
        flush_x_r <= flush_x_r + COORD_W'(2);
        if (tok.last_col) begin
          flush_r <= 1'b0;
          skip_flush_r <= 1'b0;
          if (skip_flush_r) begin
            skip_done_r <= 1'b1;
          end else begin
            expect_sof_r <= 1'b1;
          end
        end
      end
    end
  end

  // count beats owed to the output queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(tok_valid) - CREDIT_W'(out_pop);
    end
  end

  // Ping-pong line memory after "Design of MobileNetV1 SSD Target Detection
  // Accelerator Based on FPGA", section 4.2: one bank takes the incoming row
  // pair while the other is read for the previous one.
  assign lb_addr = LB_ADDR_W'(tok.x >> 1);
  assign lb_wdata.pix = i_in.pix;
  assign lb_wdata.protect = i_in.protect;

  always_comb begin
    lb_we = '0;
    lb_re = '0;
    lb_we[wr_bank_r] = in_take;
    lb_re[!wr_bank_r] = tok_valid;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    slr_ram_1r1w #(
        .DEPTH(LB_DEPTH),
        .WIDTH(LB_WORD_W)
    ) u_line (
        .i_clk  (i_clk),
        .i_we   (lb_we[b]),
        .i_waddr(lb_addr),
        .i_wdata(lb_wdata),
        .i_re   (lb_re[b]),
        .i_raddr(lb_addr),
        .o_rdata(lb_rdata[b])
    );
  end

  // register the token beside the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= tok_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_valid) begin
      s1_tok_r  <= tok;
      s1_quad_r <= lb_wdata;
      s1_bank_r <= !wr_bank_r;
    end
  end

  // stack four rows per column, replicating the top and bottom edges
  assign s1_lb = lb_word_t'(lb_rdata[s1_bank_r]);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (s1_tok_r.flush) begin
        s1_block[c].pix[0] = s1_lb.pix[c];
        s1_block[c].pix[1] = s1_lb.pix[2+c];
        s1_block[c].pix[2] = s1_lb.pix[2+c];
        s1_block[c].pix[3] = s1_lb.pix[2+c];
        s1_block[c].protect[0] = s1_lb.protect[c];
        s1_block[c].protect[1] = s1_lb.protect[2+c];
        s1_block[c].protect[2] = s1_lb.protect[2+c];
        s1_block[c].protect[3] = s1_lb.protect[2+c];
      end else begin
        s1_block[c].pix[0] = s1_lb.pix[c];
        s1_block[c].pix[1] = s1_tok_r.first_row ? s1_quad_r.pix[c] : s1_lb.pix[2+c];
        s1_block[c].pix[2] = s1_quad_r.pix[c];
        s1_block[c].pix[3] = s1_quad_r.pix[2+c];
        s1_block[c].protect[0] = s1_lb.protect[c];
        s1_block[c].protect[1] = s1_tok_r.first_row ? s1_quad_r.protect[c] : s1_lb.protect[2+c];
        s1_block[c].protect[2] = s1_quad_r.protect[c];
        s1_block[c].protect[3] = s1_quad_r.protect[2+c];
      end
    end
  end

  // emit the held block once its right neighbour is known
  assign emit = cur_valid_r && (s1_valid_r || cur_tok_r.last_col);
  assign left_col = cur_tok_r.first_col ? cur_r[0] : prev_col_r;
  assign right_col = cur_tok_r.last_col ? cur_r[1] : s1_block[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (s1_valid_r) begin
      cur_valid_r <= 1'b1;
    end else if (emit) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      prev_col_r <= cur_r[1];
      cur_r <= s1_block;
      cur_tok_r <= s1_tok_r;
    end
  end

  // Gather the 4x4 window. A disabled stage passes each pixel's own protect
  // flag, as it passes its colour.
  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      win_prot[r][0] = left_col.protect[r];
      win_prot[r][1] = cur_r[0].protect[r];
      win_prot[r][2] = cur_r[1].protect[r];
      win_prot[r][3] = right_col.protect[r];
    end
    for (int p = 0; p < NUM_PIX; p++) begin
      beat_prot[p] = win_prot[p/2+1][p%2+1];
      for (int i = 0; i < KERN; i++) begin
        for (int j = 0; j < KERN; j++) begin
          beat_prot[p] = beat_prot[p] | (cfg_r.enable && win_prot[p/2+i][p%2+j]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        s2_win_r[r][0] <= left_col.pix[r];
        s2_win_r[r][1] <= cur_r[0].pix[r];
        s2_win_r[r][2] <= cur_r[1].pix[r];
        s2_win_r[r][3] <= right_col.pix[r];
      end
      s2_meta_r.x <= cur_tok_r.x;
      s2_meta_r.y <= cur_tok_r.y;
      s2_meta_r.row_valid <= cur_tok_r.row_valid;
      s2_meta_r.protect <= beat_prot;
      s2_meta_r.eof <= cur_tok_r.eof;
      s2_meta_r.skip <= cur_tok_r.skip;
    end
  end

  // systolic array, normalization and saturation
  slr_sharp_array u_array (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_kernel(kernel),
      .i_shift (shift),
      .i_valid (s2_valid_r),
      .i_win   (s2_win_r),
      .i_meta  (s2_meta_r),
      .o_valid (arr_valid),
      .o_busy  (arr_busy),
      .o_beat  (arr_beat)
  );

  // output queue, sized by the credit count so it never overflows
  slr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(sharp_out_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arr_valid),
      .o_ready(out_push_ready),
      .i_data (arr_beat),
      .o_valid(out_fifo_valid),
      .i_ready(i_out_ready),
      .o_data (o_out),
      .o_count(out_count)
  );

  assign o_out_valid = out_fifo_valid && i_rst_n;
  assign out_pop = o_out_valid && i_out_ready;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_valid |-> out_push_ready);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(OUT_DEPTH));
  a_queue_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count <= credit_r);
  a_in_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
      i_in
  )));
  a_sof_at_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> (i_in.sof == expect_sof_r));
  a_eof_at_last_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> (i_in.eof == last_pair));
  a_skip_at_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_take && (i_in.skip != '0)) |-> (tok.first_col && !expect_sof_r && skip_done_r));
  a_skip_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_take && tok.first_col && !expect_sof_r)
    |-> (i_in.y == pair_y_r + COORD_W'(2) + COORD_W'({i_in.skip, 1'b0})));
  a_skip_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_start |-> !expect_sof_r);
  a_eol_at_last_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> (i_in.eol == tok.last_col));
  a_columns_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && cur_valid_r && !cur_tok_r.last_col)
    |-> (s1_tok_r.x == cur_tok_r.x + COORD_W'(2)));
  a_row_start_after_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && cur_valid_r && cur_tok_r.last_col) |-> s1_tok_r.first_col);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
`endif

endmodule
