slr_filt_pkg.sv
slr_filt.sv
