# Mutant 5 reset value of last_eye_r

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -F gold/slr.f gate_unit.sv slr_miter_tcache_out.sv --top slr_miter_tcache_out -DSYNTHESIS
hierarchy -top slr_miter_tcache_out
proc
flatten
memory
setundef -zero -init

[files]
gold ${GOLD_RTL}
gate_unit.sv
slr_miter_tcache_out.sv
