-F ../../../rtl/pkg/pkg.f
../../../rtl/prim/slr_skid.sv
-F ../../../rtl/mesh/mesh.f
slr_mesh_tb.sv
