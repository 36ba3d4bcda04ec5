-F ../../model/model.f
slr_model_vs_float_tb.sv
