# Reachability of the read ID proof harness, 12 cycles from reset
[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/axi_rd.f --top slr_fv_axi_rd
prep -top slr_fv_axi_rd
