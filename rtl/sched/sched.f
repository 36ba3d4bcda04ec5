slr_sched.sv
