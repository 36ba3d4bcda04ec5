slr_tcache.sv
