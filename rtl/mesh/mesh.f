slr_mesh_pkg.sv
slr_mesh_csa.sv
slr_mesh_fetch.sv
slr_mesh_interp.sv
slr_mesh.sv
