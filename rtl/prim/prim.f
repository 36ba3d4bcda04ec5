slr_fifo.sv
slr_skid.sv
slr_pipe_skid.sv
slr_ram_1r1w.sv
