# Slow-corner timing of the synthesized netlist, with a summary per unit
foreach lib $::env(LIB_FILES) { read_liberty $lib }
set top kt_top
if {[info exists ::env(TOP)]} { set top $::env(TOP) }
set expected_macros 8
if {[info exists ::env(MACROS)]} { set expected_macros $::env(MACROS) }

read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC)

report_units
set period [get_property [get_clocks clk] period]
puts [format "SYNTH clock clk period %.0f ps (%.1f MHz)" $period [expr {1.0e6 / $period}]]

# Setup checks must come back empty before any figure is trusted. An endpoint that follows
# rst_n alone, a ready output (t_rready, t_bready) or the ring node's copy of the reset
# (in_reset_q), is cut with the reset net, so check_setup lists it as unconstrained. We
# accept exactly those and fail on any other.
with_output_to_variable setup_problems {
  check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
}
set problems {}
set reset_only {}
set in_endpoints 0
foreach line [split $setup_problems "\n"] {
  if {[string trim $line] eq ""} { continue }
  if {[regexp {^Warning: There (is|are) [0-9]+ unconstrained endpoints?\.$} $line]} {
    set in_endpoints 1
    continue
  }
  if {$in_endpoints && [regexp {^\s+(\S+)$} $line -> name]} {
    set endpoint [get_ports -quiet $name]
    if {$endpoint eq ""} { set endpoint [get_pins -quiet $name] }
    if {$endpoint ne ""} {
      set starts {}
      foreach start [get_fanin -to $endpoint -startpoints_only -flat] {
        lappend starts [get_full_name $start]
      }
      if {$starts eq "rst_n"} {
        lappend reset_only $name
        continue
      }
    }
  } else {
    set in_endpoints 0
  }
  lappend problems $line
}
if {[llength $problems]} {
  puts [join $problems "\n"]
  puts "SYNTH check_setup found problems"
  exit 1
}
puts "SYNTH check_setup clean: one clock, no loop, every endpoint constrained except\
  [llength $reset_only] reset-only endpoints ([lsort $reset_only])"

# The L2 holds two banks of four way macros
set macros [llength [get_cells -hierarchical -quiet -filter "ref_name == fakeram7_128x64"]]
puts "SYNTH macros fakeram7_128x64: $macros ($expected_macros expected)"

# Worst endpoint per unit instance, keyed by the path up to the first u_ instance
# (u_l2tlb, g_port[2].u_utlb)
set worst [dict create]
set paths [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach path $paths {
  set name [get_full_name [get_property $path endpoint]]
  set unit $top
  if {[regexp -indices {(?:^|[./])u_[A-Za-z0-9_]+} $name match]} {
    set unit [string range $name 0 [lindex $match 1]]
  }
  set slack [get_property $path slack]
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $path]
  }
}
puts "SYNTH endpoints timed: [llength $paths]"

# Logic levels count the cells after the launching flop or input port. Path objects
# are freed by the next search, so we read them all before any report.
proc instance_of {pin} {
  set cut [string last "/" $pin]
  return [expr {$cut < 0 ? "" : [string range $pin 0 [expr {$cut - 1}]]}]
}
set summary {}
foreach unit [lsort [dict keys $worst]] {
  lassign [dict get $worst $unit] slack path
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  set launch [instance_of $from]
  set levels 0
  foreach point [get_property $path points] {
    set pin [get_full_name [get_property $point pin]]
    if {[instance_of $pin] in [list "" $launch]} { continue }
    if {[get_property [get_property $point pin] direction] eq "output"} { incr levels }
  }
  lappend summary [format "SYNTH worst slack %-18s %8.1f ps, %2d levels, %s to %s" \
    $unit $slack $levels $from $to]
  dict set worst $unit $to
}
foreach unit [lsort [dict keys $worst]] {
  puts "Worst path of $unit"
  report_checks -path_delay max -to [dict get $worst $unit] -format full_clock_expanded -digits 1
}
puts [join $summary "\n"]

# A unit run budgets its ports without their neighbours, so we give the worst
# flop-to-flop path apart from the port paths
set internal [find_timing_paths -path_delay max \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {[llength $internal]} {
  set path [lindex $internal 0]
  puts [format "SYNTH worst flop-to-flop slack %.1f ps, %s to %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
puts [format "SYNTH WNS %.1f ps, TNS %.1f ps" $wns $tns]
if {$macros != $expected_macros} {
  puts "SYNTH failed: $macros way macros instead of $expected_macros"
  exit 1
}
if {$wns < 0} {
  puts "SYNTH failed: 425 MHz not met at the slow corner"
  exit 1
}
puts "SYNTH 425 MHz met at the slow corner"
