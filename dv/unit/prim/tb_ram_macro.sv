// RAM wrapper tiles against a behavioural array

module tb_ram_macro_port #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int SHAPE = 0
) (
    input  logic i_clk,
    input  int   i_cycle,
    output int   o_checked,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we = 1'b0;
  logic              re = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model       [DEPTH];
  logic [ WIDTH-1:0] expected = '0;
  logic              read_done = 1'b0;
  int                checked = 0;
  int                errors = 0;

  assign o_checked = checked;
  assign o_errors  = errors;

  slr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // compare the read word, then step the model: read before write, hold without a read
  always @(posedge i_clk) begin
    if (read_done) begin
      checked <= checked + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display("[cycle %0d] shape %0d: read %h, expected %h", i_cycle, SHAPE, rdata, expected);
        end
      end
    end
    if (re) begin
      expected  <= model[raddr];
      read_done <= 1'b1;
    end
    if (we) model[waddr] <= wdata;
  end

  // Fill every word first, then write and read random words, some reads at the written word.
  always @(posedge i_clk) begin
    logic [255:0] word;
    int           next_waddr;

    word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    wdata <= WIDTH'(word);
    if (i_cycle < DEPTH) begin
      we    <= 1'b1;
      waddr <= ADDR_W'(i_cycle);
      re    <= 1'b0;
    end else begin
      next_waddr = $urandom_range(DEPTH - 1);
      we    <= ($urandom_range(99) < 50);
      waddr <= ADDR_W'(next_waddr);
      re    <= ($urandom_range(99) < 60);
      raddr <= ADDR_W'(($urandom_range(99) < 10) ? next_waddr : $urandom_range(DEPTH - 1));
    end
  end

endmodule

// The tile models count their use in the module of this name, which is the
// top of the gate-level replay as well.
module slr_gate_replay;

  localparam int CYCLES = 20000;
  localparam int PORTS = 4;

  // tile use, counted by the tile models
  integer tile_writes = 0;
  integer tiles_written = 0;
  integer tile_reads = 0;
  integer tiles_read = 0;

  logic           clk = 1'b0;
  int             cycle_count = 0;
  int             checked[PORTS];
  int             errors [PORTS];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
  end

  // three tile rows of two 128-deep columns
  tb_ram_macro_port #(
      .DEPTH(300),
      .WIDTH(100),
      .SHAPE(0)
  ) u_rows (
      .i_clk    (clk),
      .i_cycle  (cycle_count),
      .o_checked(checked[0]),
      .o_errors (errors[0])
  );

  // one row of two 64-deep columns
  tb_ram_macro_port #(
      .DEPTH(64),
      .WIDTH(80),
      .SHAPE(1)
  ) u_deep64 (
      .i_clk    (clk),
      .i_cycle  (cycle_count),
      .o_checked(checked[1]),
      .o_errors (errors[1])
  );

  // one row of four 32-deep columns
  tb_ram_macro_port #(
      .DEPTH(32),
      .WIDTH(150),
      .SHAPE(2)
  ) u_deep32 (
      .i_clk    (clk),
      .i_cycle  (cycle_count),
      .o_checked(checked[2]),
      .o_errors (errors[2])
  );

  // small enough to stay in flops
  tb_ram_macro_port #(
      .DEPTH(16),
      .WIDTH(64),
      .SHAPE(3)
  ) u_flops (
      .i_clk    (clk),
      .i_cycle  (cycle_count),
      .o_checked(checked[3]),
      .o_errors (errors[3])
  );

  // report each half of the run
  initial begin
    int total_checked;
    int total_errors;

    $display("ram_macro: four RAM shapes against behavioural arrays for %0d cycles", CYCLES);
    for (int half = 1; half <= 2; half++) begin
      wait (cycle_count == half * CYCLES / 2);
      total_checked = 0;
      total_errors  = 0;
      for (int p = 0; p < PORTS; p++) begin
        total_checked += checked[p];
        total_errors  += errors[p];
      end
      $display("ram_macro: cycle %0d, %0d reads checked, %0d errors", cycle_count, total_checked,
               total_errors);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (checked[p] < CYCLES / 2) begin
        $display("ram_macro: shape %0d checked only %0d reads", p, checked[p]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
