+define+SLR_ASAP7_MACROS
../../../rtl/prim/slr_ram_1r1w.sv
../../gate/slr_gate_macros.v
tb_ram_macro.sv
