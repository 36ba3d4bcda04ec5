slr_out.sv
