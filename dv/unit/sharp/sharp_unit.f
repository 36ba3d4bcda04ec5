-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/prim/prim.f
-F ../../../rtl/sharp/sharp.f
tb_sharp.sv
