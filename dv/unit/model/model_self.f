-F ../../model/model.f
slr_model_self_tb.sv
