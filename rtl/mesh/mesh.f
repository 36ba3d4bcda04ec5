slr_mesh.sv
