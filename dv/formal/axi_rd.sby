# Read routing and read IDs, bounded to 11 cycles from reset
[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -F ../../../../dv/formal/axi_rd.f --top slr_fv_axi_rd
prep -top slr_fv_axi_rd
