slr_xform_pkg.sv
slr_xform_lane.sv
slr_xform.sv
