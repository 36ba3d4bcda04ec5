slr_csr_pkg.sv
slr_csr_bank.sv
slr_csr_pose.sv
slr_csr_bind.sv
slr_csr_ctx.sv
slr_csr_glb.sv
slr_csr_sweep.sv
slr_csr.sv
