# Mutant 30 cleared layer field

[gold]
read_slang -F gold/slr.f --top slr_filt -DSYNTHESIS --blackboxed-module slr_skid
hierarchy -top slr_filt
proc
# Drop flops that nothing reads, because the mutant changes only those
# and eqy would otherwise match them by name.
opt_clean -purge

[gate]
read_slang -F gate/slr.f --top slr_filt -DSYNTHESIS --blackboxed-module slr_skid
hierarchy -top slr_filt
proc
# Drop flops that nothing reads, because the mutant changes only those
# and eqy would otherwise match them by name.
opt_clean -purge

[strategy sat]
use sat
depth 5
