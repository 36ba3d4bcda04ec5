-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/prim/prim.f
-F ../../../rtl/axi_rd/axi_rd.f
../../tb/slr_tb_mem_pkg.sv
tb_axi_rd.sv
../../formal/slr_axi_rd_props.sv
../../formal/slr_axi_rd_id_props.sv
../../formal/slr_axi_rd_bind.sv
