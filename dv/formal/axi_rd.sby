# Read routing and read IDs, bounded to 12 cycles from reset
[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/axi_rd.f --top slr_fv_axi_rd
prep -top slr_fv_axi_rd
