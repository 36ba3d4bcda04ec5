# Slow-corner timing of the linked netlist

# print the memory of the run after each step
proc memory_after {step} {
  puts "sta: memory [expr {[sta::memory_usage] >> 20}] MB after $step"
}


foreach lib $::env(SLR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SLR_NETLIST)
memory_after reading
link_design slr_top
memory_after linking
read_sdc $::env(SLR_SDC)

# list anything left untimed, one line each
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
set setup_lines [split [string trim [sta::redirect_string_end]] \n]
puts "sta: check_setup"
foreach line $setup_lines {
  if {[string trim $line] ne ""} {
    puts "check_setup [string trim $line]"
  }
}

memory_after check_setup
puts "sta: worst slack"
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
memory_after slack

puts "sta: worst paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary -digits 1

# full detail of the worst paths for logic depth
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format full -digits 1 \
  -fields {fanout} > $::env(SLR_PATHS)
memory_after paths

# find the unit instances under the top
set units {}
foreach cell [get_cells *] {
  if {[lsearch -exact $::env(SLR_UNITS) [get_property $cell ref_name]] >= 0} {
    lappend units $cell
  }
}
if {[llength $units] == 0} {
  puts "sta: FAILED, no unit instances under slr_top"
  exit 1
}

# worst path out of and into each unit
puts "sta: unit crossings"
foreach unit $units {
  set name [get_full_name $unit]
  set outputs [get_pins -of_objects $unit -filter "direction == output"]
  set inputs [get_pins -of_objects $unit -filter "direction == input"]
  puts "sta: crossing from $name"
  report_checks -path_delay max -through $outputs -group_path_count 1 -format summary -digits 1
  puts "sta: crossing into $name"
  report_checks -path_delay max -through $inputs -group_path_count 1 -format summary -digits 1
}

memory_after crossings

# worst path from the reset port into each unit
puts "sta: reset paths"
foreach unit $units {
  set name [get_full_name $unit]
  set pin [get_pins -quiet $name/i_rst_n]
  if {[llength $pin] == 0} {
    continue
  }
  puts "sta: reset into $name"
  report_checks -path_delay max -from [get_ports i_rst_n] -through $pin -group_path_count 1 \
    -format summary -digits 1
}

# An output counts as registered when only buffers and inverters lie
# between it and a flop or macro within a few levels. Hierarchical pins and
# top-level ports in the cone are skipped. The search goes ten levels deep
# because the port buffer and a buffer tree can sit between flop and pin.
memory_after resets
puts "sta: unregistered unit outputs"
foreach unit $units {
  foreach pin [get_pins -of_objects $unit -filter "direction == output"] {
    set state no_flop
    foreach cell [get_cells -of_objects [get_fanin -to $pin -flat -levels 10]] {
      set ref [get_property $cell ref_name]
      if {[get_full_name $cell] eq "" || [lsearch -exact $::env(SLR_UNITS) $ref] >= 0} {
        continue
      }
      if {[regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF|fakeregfile|fakeram)} $ref]} {
        set state flop
      } elseif {![regexp {^(BUF|INV|HB[0-9]|TIEHI|TIELO)} $ref]} {
        set state logic
        break
      }
    }
    if {$state ne "flop"} {
      puts "unregistered [get_full_name $pin] $state"
    }
  }
}
memory_after outputs
puts "sta: done"
