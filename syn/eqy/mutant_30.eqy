[gold]
read_slang -F gold/slr.f --top slr_filt -DSYNTHESIS --blackboxed-module slr_skid
hierarchy -top slr_filt
proc
opt_clean -purge

[gate]
read_slang -F gate/slr.f --top slr_filt -DSYNTHESIS --blackboxed-module slr_skid
hierarchy -top slr_filt
proc
opt_clean -purge

[strategy sat]
use sat
depth 5
