../../../rtl/pkg/slr_pkg.sv
-F ../../../rtl/prim/prim.f
-F ../../../rtl/xform/xform.f
xform_unit_tb.sv
