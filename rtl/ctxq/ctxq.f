slr_ctxq_pkg.sv
slr_ctxq.sv
