# Mutant 23 default of ctx_wr

[gold]
read_slang -F gold/slr.f --top slr_csr -DSYNTHESIS --blackboxed-module slr_csr_glb --blackboxed-module slr_csr_pose --blackboxed-module slr_csr_bind --blackboxed-module slr_csr_ctx
hierarchy -top slr_csr
proc

[gate]
read_slang -F gate/slr.f --top slr_csr -DSYNTHESIS --blackboxed-module slr_csr_glb --blackboxed-module slr_csr_pose --blackboxed-module slr_csr_bind --blackboxed-module slr_csr_ctx
hierarchy -top slr_csr
proc

[strategy sat]
use sat
depth 5
