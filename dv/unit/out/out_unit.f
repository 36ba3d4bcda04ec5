-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/prim/prim.f
-F ../../../rtl/out/out.f
