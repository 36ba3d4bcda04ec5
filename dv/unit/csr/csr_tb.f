../../../rtl/pkg/slr_pkg.sv
../../../rtl/pkg/slr_reg_pkg.sv
-F ../../../rtl/csr/csr.f
slr_csr_model_pkg.sv
slr_csr_tb.sv
