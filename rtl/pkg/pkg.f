slr_pkg.sv
slr_reg_pkg.sv
