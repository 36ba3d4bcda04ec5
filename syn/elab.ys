# whole-design elaboration checks
read_slang -F rtl/slr.f --top slr_top -DSYNTHESIS
hierarchy -check -top slr_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
tee -o build/elab/stat.txt stat
