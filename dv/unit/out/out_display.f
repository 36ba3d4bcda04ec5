-F out_unit.f
tb_out_display.sv
