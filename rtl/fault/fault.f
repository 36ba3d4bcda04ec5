slr_fault.sv
