-F out_unit.f
tb_out_writeback.sv
