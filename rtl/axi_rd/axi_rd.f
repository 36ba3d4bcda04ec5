slr_axi_rd.sv
