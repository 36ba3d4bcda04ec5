# Mutant 7 reset value of id_ctx_r

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -F gold/slr.f gate_unit.sv slr_miter_axi_rd.sv --top slr_miter_axi_rd -DSYNTHESIS
hierarchy -top slr_miter_axi_rd
proc
flatten
memory
setundef -zero -init

[files]
gold ${GOLD_RTL}
gate_unit.sv
slr_miter_axi_rd.sv
