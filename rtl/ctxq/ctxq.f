slr_ctxq.sv
