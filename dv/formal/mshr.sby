# MSHR fill ownership, unbounded by k-induction
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/mshr.f --top slr_fv_mshr
prep -top slr_fv_mshr

