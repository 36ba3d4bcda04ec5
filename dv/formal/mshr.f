-F ../../rtl/pkg/pkg.f
-F ../../rtl/prim/prim.f
../../rtl/tcache/slr_tcache_pkg.sv
../../rtl/tcache/slr_tcache_mshr.sv
slr_tcache_mshr_props.sv
slr_tcache_mshr_bind.sv
slr_fv_mshr.sv
