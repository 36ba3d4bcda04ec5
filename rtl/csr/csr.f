slr_csr.sv
