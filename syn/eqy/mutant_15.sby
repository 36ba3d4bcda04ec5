[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang -F gold/slr.f --top slr_ctxq -DSYNTHESIS
hierarchy -top slr_ctxq
proc
flatten
rename slr_ctxq slr_ctxq_gold
hierarchy -top slr_ctxq_gold
read_slang -F gate/slr.f --top slr_ctxq -DSYNTHESIS
proc
flatten slr_ctxq
rename slr_ctxq slr_ctxq_gate
read_slang --ignore-unknown-modules gold/pkg/slr_pkg.sv slr_miter_ctxq.sv --top slr_miter_ctxq
hierarchy -top slr_miter_ctxq
proc
flatten

[files]
gold ${GOLD_RTL}
gate ${GATE_RTL}
slr_miter_ctxq.sv
