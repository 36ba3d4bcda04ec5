# Read routing of the ID tracker, bounded to 10 cycles from reset
[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/axi_rd.f --top slr_fv_axi_rd
prep -top slr_fv_axi_rd
