// Slice scheduler testbench with tight pacing limits

module slr_sched_pace_tb;

  slr_sched_tb #(
      .SLICE_START_QUADS(24),
      .RT_BACKLOG_QUADS (72)
  ) u_tb ();

endmodule
