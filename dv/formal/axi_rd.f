-F ../../rtl/pkg/pkg.f
-F ../../rtl/prim/prim.f
-F ../../rtl/axi_rd/axi_rd.f
slr_axi_rd_props.sv
slr_axi_rd_id_props.sv
slr_axi_rd_fv_bind.sv
slr_fv_axi_rd.sv
