slr_pdiv_pkg.sv
slr_pdiv_div.sv
slr_pdiv_lane.sv
slr_pdiv.sv
