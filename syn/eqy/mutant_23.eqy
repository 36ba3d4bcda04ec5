[gold]
read_slang -F gold/slr.f --top slr_csr -DSYNTHESIS
hierarchy -top slr_csr
proc
flatten

[gate]
read_slang -F gate/slr.f --top slr_csr -DSYNTHESIS
hierarchy -top slr_csr
proc
flatten

[strategy sat]
use sat
depth 5
