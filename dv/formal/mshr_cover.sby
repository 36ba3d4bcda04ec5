# Reachability of the MSHR proof harness, 20 cycles from reset
[options]
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/mshr.f --top slr_fv_mshr
prep -top slr_fv_mshr
