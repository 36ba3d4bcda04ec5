# Display row pair grant bound, bounded to 16 cycles from reset
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/sched.f --top slr_fv_sched
prep -top slr_fv_sched
