slr_filt_pkg.sv
slr_filt_bilinear.sv
slr_filt_matrix.sv
slr_filt_blend.sv
slr_filt.sv
