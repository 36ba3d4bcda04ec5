../../../rtl/pkg/slr_pkg.sv
-F ../../../rtl/prim/prim.f
-F ../../../rtl/pdiv/pdiv.f
pdiv_unit_tb.sv
