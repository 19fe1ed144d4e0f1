# Slow-corner timing of the synthesized netlist, with a summary per unit
foreach lib $::env(LIB_FILES) { read_liberty $lib }
read_verilog $::env(NETLIST)
link_design kt_top
read_sdc $::env(SDC)

report_units
set period [get_property [get_clocks clk] period]
puts [format "SYNTH clock clk period %.0f ps (%.1f MHz)" $period [expr {1.0e6 / $period}]]

# Setup checks must come back empty before any figure is trusted
with_output_to_variable setup_problems {
  check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
}
if {[string trim $setup_problems] ne ""} {
  puts $setup_problems
  puts "SYNTH check_setup found problems"
  exit 1
}
puts "SYNTH check_setup clean: every endpoint constrained, one clock, no loop"

# The L2 holds two banks of four way macros
set macros [llength [get_cells -hierarchical -quiet -filter "ref_name == fakeram7_128x64"]]
puts "SYNTH macros fakeram7_128x64: $macros (8 expected)"

# Worst endpoint per unit, keyed by the first u_ instance on the path
set worst [dict create]
set ends [dict create]
set paths [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach path $paths {
  set name [get_full_name [get_property $path endpoint]]
  set unit "top"
  foreach segment [split $name "/."] {
    if {[string match "u_*" $segment]} {
      set unit [regsub {\[[0-9]+\]$} $segment ""]
      break
    }
  }
  set slack [get_property $path slack]
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
    dict set ends $unit $name
  }
}
puts "SYNTH endpoints timed: [llength $paths]"
foreach unit [lsort [dict keys $worst]] {
  puts "Worst path of $unit"
  report_checks -path_delay max -to [dict get $ends $unit] -format full_clock_expanded -digits 1
}
foreach unit [lsort [dict keys $worst]] {
  puts [format "SYNTH worst slack %-12s %9.1f ps at %s" $unit [dict get $worst $unit] [dict get $ends $unit]]
}

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
puts [format "SYNTH WNS %.1f ps, TNS %.1f ps" $wns $tns]
if {$macros != 8} {
  puts "SYNTH failed: $macros way macros instead of 8"
  exit 1
}
if {$wns < 0} {
  puts "SYNTH failed: 425 MHz not met at the slow corner"
  exit 1
}
puts "SYNTH 425 MHz met at the slow corner"
