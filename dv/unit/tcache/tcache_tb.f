-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/prim/prim.f
-F ../../../rtl/tcache/tcache.f
../../tb/slr_tb_mem_pkg.sv
../../tb/slr_tb_miss_pkg.sv
tb_tcache.sv
../../formal/slr_tcache_mshr_props.sv
../../formal/slr_tcache_mshr_bind.sv
