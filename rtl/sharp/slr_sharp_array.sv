// Sharpen systolic array

module slr_sharp_array
  import slr_pkg::*;
  import slr_sharp_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  kernel_t                                                 i_kernel,
    input  logic       [         3:0]                               i_shift,
    input  logic                                                    i_valid,
    input  logic       [WIN_ROWS-1:0][WIN_COLS-1:0][COMP_PIX_W-1:0] i_win,
    input  beat_meta_t                                              i_meta,
    output logic                                                    o_valid,
    output logic                                                    o_busy,
    output sharp_out_t                                              o_beat
);

  localparam int DEPTH = KERN + 2;

  typedef logic signed [ACC_W-1:0] acc_t;

  // Cut-set systolization after "Hardware Acceleration of 2D Convolution
  // Using Systolic Array", section 3.6: each kernel row is a linear systolic
  // row of three PEs with a register on every partial-sum edge, so the pixel
  // inputs of PE j are delayed by j stages to stay on the same cut.
  logic       [WIN_ROWS-1:0][WIN_COLS-2:0][COMP_PIX_W-1:0]           win_d1_r;
  logic       [WIN_ROWS-1:0][WIN_COLS-3:0][COMP_PIX_W-1:0]           win_d2_r;
  acc_t       [ NUM_PIX-1:0][NUM_CHAN-1:0][      KERN-1:0][KERN-1:0] psum;
  acc_t       [ NUM_PIX-1:0][NUM_CHAN-1:0]                           total_r;
  logic       [ NUM_PIX-1:0][   PIX_W-1:0]                           result_r;
  acc_t                                                              rnd;
  logic       [   DEPTH-1:0]                                         valid_r;
  beat_meta_t [   DEPTH-1:0]                                         meta_r;

  // delay window columns onto the cuts
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      for (int c = 0; c < WIN_COLS - 1; c++) begin
        win_d1_r[r][c] <= i_win[r][c+1];
      end
      for (int c = 0; c < WIN_COLS - 2; c++) begin
        win_d2_r[r][c] <= win_d1_r[r][c+1];
      end
    end
  end

  // three linear systolic rows per output pixel and channel
  for (genvar p = 0; p < NUM_PIX; p++) begin : g_pix
    localparam int RO = p / 2;
    localparam int CO = p % 2;
    for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_chan
      for (genvar i = 0; i < KERN; i++) begin : g_row
        slr_sharp_pe u_pe0 (
            .i_clk  (i_clk),
            .i_coef (i_kernel[i][0]),
            .i_pixel(i_win[RO+i][CO][ch*COMP_CH_W+:COMP_CH_W]),
            .i_sum  ('0),
            .o_sum  (psum[p][ch][i][0])
        );

        slr_sharp_pe u_pe1 (
            .i_clk  (i_clk),
            .i_coef (i_kernel[i][1]),
            .i_pixel(win_d1_r[RO+i][CO][ch*COMP_CH_W+:COMP_CH_W]),
            .i_sum  (psum[p][ch][i][0]),
            .o_sum  (psum[p][ch][i][1])
        );

        slr_sharp_pe u_pe2 (
            .i_clk  (i_clk),
            .i_coef (i_kernel[i][2]),
            .i_pixel(win_d2_r[RO+i][CO][ch*COMP_CH_W+:COMP_CH_W]),
            .i_sum  (psum[p][ch][i][1]),
            .o_sum  (psum[p][ch][i][2])
        );
      end
    end
  end

  // add the three rows and the rounding constant
  assign rnd = $signed(ACC_W'(1) << (i_shift + 5'(COMP_FRAC_W - 1)));

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        total_r[p][ch] <= psum[p][ch][0][2] + psum[p][ch][1][2] + psum[p][ch][2][2] + rnd;
      end
    end
  end

  // Normalize and saturate to 10 bits, after the saturation correction unit
  // of the same report, section 3.9.7. The shift also drops the four fraction
  // bits of the composite.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        acc_t shifted;
        shifted = total_r[p][ch] >>> (i_shift + 5'(COMP_FRAC_W));
        if (shifted < 0) begin
          result_r[p][ch*CH_W+:CH_W] <= '0;
        end else if (shifted > acc_t'(1023)) begin
          result_r[p][ch*CH_W+:CH_W] <= '1;
        end else begin
          result_r[p][ch*CH_W+:CH_W] <= $unsigned(shifted[CH_W-1:0]);
        end
      end
    end
  end

  // carry valid and position beside the array
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= i_meta;
    for (int s = 1; s < DEPTH; s++) begin
      meta_r[s] <= meta_r[s-1];
    end
  end

  always_comb begin
    o_beat = '0;
    o_beat.x = meta_r[DEPTH-1].x;
    o_beat.y = meta_r[DEPTH-1].y;
    o_beat.row_valid = meta_r[DEPTH-1].row_valid;
    o_beat.protect = meta_r[DEPTH-1].protect;
    o_beat.eof = meta_r[DEPTH-1].eof;
    o_beat.skip = meta_r[DEPTH-1].skip;
    o_beat.pix = result_r;
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_busy  = |valid_r;

`ifndef SYNTHESIS
  a_beat_has_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_beat.row_valid != 2'b00));
`endif

endmodule
