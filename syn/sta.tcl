# Slow-corner timing of the synthesized netlist

foreach lib $::env(SLR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SLR_NETLIST)
link_design slr_top
read_sdc $::env(SLR_SDC)

# flag anything left untimed
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks

puts "sta: worst slack"
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1

puts "sta: worst paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary -digits 1

# full detail of the worst paths for logic depth
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format full -digits 1 -fields {fanout} > $::env(SLR_PATHS)

puts "sta: done"
