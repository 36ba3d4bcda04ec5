slr_xform_pkg.sv
slr_xform_csa.sv
slr_xform_mul.sv
slr_xform_lane.sv
slr_xform.sv
