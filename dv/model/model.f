../tb/slr_tb_mem_pkg.sv
slr_ref_types_pkg.sv
slr_ref_pkg.sv
slr_ref_scene_pkg.sv
