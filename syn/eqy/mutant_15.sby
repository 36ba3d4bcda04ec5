# Mutant 15 reset value of err_r

[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang -F gold/slr.f gate_unit.sv slr_miter_ctxq.sv --top slr_miter_ctxq -DSYNTHESIS
hierarchy -top slr_miter_ctxq
proc
flatten
setundef -zero -init

[files]
gold ${GOLD_RTL}
gate_unit.sv
slr_miter_ctxq.sv
