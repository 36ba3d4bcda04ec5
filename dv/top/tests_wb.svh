// Writeback, YUV and sharpen tests

task automatic run_wb_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
