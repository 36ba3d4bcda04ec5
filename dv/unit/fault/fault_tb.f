../../../rtl/pkg/slr_pkg.sv
-F ../../../rtl/fault/fault.f
slr_fault_tb.sv
