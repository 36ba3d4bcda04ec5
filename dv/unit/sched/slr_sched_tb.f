-F ../../../rtl/pkg/pkg.f
../../../rtl/prim/slr_fifo.sv
-F ../../../rtl/sched/sched.f
../../tb/slr_tb_miss_pkg.sv
slr_sched_tb.sv
slr_sched_pace_tb.sv
../../formal/slr_sched_props.sv
../../formal/slr_sched_bind.sv
