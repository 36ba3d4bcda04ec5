slr_fault_watchdog.sv
slr_fault.sv
