slr_xform.sv
