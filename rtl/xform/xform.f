slr_xform_pkg.sv
slr_xform.sv
