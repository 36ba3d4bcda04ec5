slr_top.sv
