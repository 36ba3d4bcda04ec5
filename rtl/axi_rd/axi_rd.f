slr_axi_rd_pkg.sv
slr_axi_rd.sv
