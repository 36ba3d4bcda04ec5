-F ../../../rtl/pkg/pkg.f
../../../rtl/prim/slr_skid.sv
../../../rtl/prim/slr_ram_1r1w.sv
-F ../../../rtl/mesh/mesh.f
slr_mesh_tb.sv
