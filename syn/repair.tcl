# Buffering and sizing of one unit netlist

foreach lef $::env(SLR_LEFS) {
  read_lef $lef
}
foreach lib $::env(SLR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SLR_NETLIST)
link_design $::env(SLR_UNIT)
read_sdc $::env(SLR_SDC)

# keep the cells the flow keeps out
set_dont_use $::env(SLR_DONT_USE)

# The netlist has no placement yet, so wires count as zero length and only
# the pin loads, slews and fan-outs are repaired. Ports get a buffer each
# first, as the flow does at global placement, so that a unit input with
# many loads is buffered inside the unit.
puts "repair: $::env(SLR_UNIT) before buffering"
report_worst_slack -max -digits 1

# Take out the buffer chains of synthesis first, as the flow's floorplan
# step does. Left in, each link of a chain gets its own buffer tree.
remove_buffers
buffer_ports -inputs -outputs
repair_design -pre_placement
puts "repair: $::env(SLR_UNIT) after buffering"
report_worst_slack -max -digits 1
report_tns -digits 1
report_design_area

write_verilog $::env(SLR_REPAIRED)

# worst paths of the unit alone, each port with the chip budget
if {[info exists ::env(SLR_PATHS)]} {
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary -digits 1
  report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -format full -digits 1 \
    -fields {fanout cap slew} > $::env(SLR_PATHS)
}
puts "repair: done"
