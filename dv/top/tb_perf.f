-F ../../rtl/slr.f
+incdir+.
../tb/slr_tb_mem_pkg.sv
../tb/slr_tb_miss_pkg.sv
../model/slr_ref_types_pkg.sv
../model/slr_ref_pkg.sv
slr_tb_pkg.sv
../tb/slr_apb_master.sv
slr_tb_env_pkg.sv
../tb/slr_axi_mem.sv
../tb/slr_disp_sink.sv
tb_perf.sv
