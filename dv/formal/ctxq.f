-F ../../rtl/pkg/pkg.f
../../rtl/ctxq/slr_ctxq_pkg.sv
../../rtl/ctxq/slr_ctxq.sv
slr_ctxq_props.sv
slr_ctxq_bind.sv
slr_fv_ctxq.sv
