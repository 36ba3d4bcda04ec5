slr_sharp.sv
