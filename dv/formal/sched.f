-F ../../rtl/pkg/pkg.f
../../rtl/prim/slr_fifo.sv
-F ../../rtl/sched/sched.f
slr_sched_props.sv
slr_fv_sched_bind.sv
slr_fv_sched.sv
