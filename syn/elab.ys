# whole-design elaboration checks
read_slang -F rtl/slr.f --top slr_top -DSYNTHESIS --threads 2
hierarchy -check -top slr_top

# The frontend has already run the decision-tree passes of proc, which take most of the time,
# so only the passes that turn the syncs into flops, latches and memory writes are left.
proc_arst
proc_dlatch
proc_dff
proc_memwr
proc_clean

# Clean before the check, because -noinit fails on the unused locals of functions.
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
