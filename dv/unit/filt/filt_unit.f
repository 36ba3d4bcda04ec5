../../../rtl/pkg/slr_pkg.sv
-F ../../../rtl/prim/prim.f
-F ../../../rtl/filt/filt.f
filt_unit_tb.sv
