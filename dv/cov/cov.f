slr_cov_pdiv.sv
slr_cov_tcache_foot.sv
slr_cov_tcache_pass.sv
slr_cov_tcache_tags.sv
slr_cov_sched.sv
slr_cov_csr_pose.sv
slr_cov_ctx_reset.sv
slr_cov_out_disp.sv
slr_cov_fault.sv
slr_cov_bind.sv
