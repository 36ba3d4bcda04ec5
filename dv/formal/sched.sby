# Display row pair grant bound with writeback credits, holds and halts free
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/sched.f --top slr_fv_sched
prep -top slr_fv_sched
