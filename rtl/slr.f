-F pkg/pkg.f
-F prim/prim.f
-F csr/csr.f
-F ctxq/ctxq.f
-F sched/sched.f
-F mesh/mesh.f
-F xform/xform.f
-F pdiv/pdiv.f
-F tcache/tcache.f
-F axi_rd/axi_rd.f
-F filt/filt.f
-F sharp/sharp.f
-F out/out.f
-F fault/fault.f
-F top/top.f
