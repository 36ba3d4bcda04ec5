slr_filt.sv
