slr_out_pkg.sv
slr_out_disp.sv
slr_out_wb.sv
slr_out.sv
