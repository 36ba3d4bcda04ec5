# Context reset drain bound, unbounded by k-induction
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/ctxq.f --top slr_fv_ctxq
prep -top slr_fv_ctxq
