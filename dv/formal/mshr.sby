# MSHR fill ownership, 4 MSHRs in 2 groups of 2 shared by 2 banks, 2 contexts, unbounded by k-induction
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/mshr.f --top slr_fv_mshr
prep -top slr_fv_mshr

