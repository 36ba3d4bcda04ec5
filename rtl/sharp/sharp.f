slr_sharp_pkg.sv
slr_sharp_pe.sv
slr_sharp_array.sv
slr_sharp.sv
