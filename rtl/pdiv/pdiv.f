slr_pdiv.sv
