slr_sched_pkg.sv
slr_sched_cover.sv
slr_sched_issue.sv
slr_sched_rt.sv
slr_sched_drr.sv
slr_sched_walker.sv
slr_sched_vtx.sv
slr_sched.sv
