-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/prim/prim.f
-F ../../../rtl/ctxq/ctxq.f
../../tb/slr_tb_mem_pkg.sv
tb_ctxq.sv
../../formal/slr_ctxq_props.sv
../../formal/slr_ctxq_bind.sv
