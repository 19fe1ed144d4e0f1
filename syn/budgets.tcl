# Port budgets of the layout units, from the full-size netlist of make synth
set top kt_top

# The margin is added to every input arrival. It stands for the wire between
# two units and the skew between their clock trees, which the unplaced netlist
# does not have.
set wire_margin 150

# Layout units and their instances in the full design. The micro-TLB gets the
# worst of its four instances, and kt_inv is laid out with its ring node. Every
# instance is a module of its own in the netlist (SYNTH_KEEP_MODULES in
# syn/config.mk), so its pins carry the unit's port names.
set units {
  kt_regs     {u_regs}
  kt_power    {u_power}
  kt_fault    {u_fault}
  kt_inv_node {u_inv u_ring}
  kt_ctx      {u_ctx}
  kt_ptw      {u_ptw}
  kt_l2tlb    {u_l2tlb}
  kt_utlb     {g_port[0].u_utlb g_port[1].u_utlb g_port[2].u_utlb g_port[3].u_utlb}
}

# Clock ports take no data budget, and the node_id strap is not timed
set skipped_ports {clk gated_clk node_id}

# Corners: setup at the slow one, hold at the fast one
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIB_FILES) { read_liberty -corner BC $lib }
# The reset is timed here as in a layout run, so that each unit's rst_n gets
# its arrival from the full design and the paths that it starts through the
# units (rst_n to kt_fault's idle and on into kt_power) are checked for fit.
set ::env(KT_TIME_RESET) 1
read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC)
set period [get_property [get_clocks clk] period]

proc escape {name} { return [string map {[ \\[ ] \\] * \\* ? \\?} $name] }

# report_arrival and report_required print "(clk ^) r min:max f min:max" for
# each clock edge. We return the lowest and highest min and the lowest and
# highest max over both transitions.
proc pin_times {command pin corner} {
  sta::redirect_string_begin
  $command -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  set times {}
  foreach {- min max} [regexp -all -inline {[rf] (-?[0-9.]+):(-?[0-9.]+)} $text] {
    if {![llength $times]} {
      set times [list $min $min $max $max]
    } else {
      lassign $times min_low min_high max_low max_high
      set times [list [expr {min($min_low, $min)}] [expr {max($min_high, $min)}] \
        [expr {min($max_low, $max)}] [expr {max($max_high, $max)}]]
    }
  }
  return $times
}

# rst_n arrives from the integrator's reset synchronizer, at the figures that
# the SDC takes from Reset in the interface specification, and every unit's
# rst_n budget counts from there
set reset_late [lindex [pin_times report_arrival [get_ports rst_n] WC] 3]
set reset_early [lindex [pin_times report_arrival [get_ports rst_n] BC] 0]
if {$reset_late eq "" || $reset_early eq ""} { error "BUDGET rst_n has no arrival in $::env(SDC)" }
puts [format "BUDGET rst_n arrives at %.1f ps latest, %.1f ps earliest" $reset_late $reset_early]

# Leaf pins and top-level ports on a net, through every kept module it enters
proc leaf_pins {net} {
  set leaves {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {![get_property $pin is_hierarchical]} { lappend leaves $pin }
  }
  $iterator finish
  return $leaves
}

proc inside {name instances} {
  foreach instance $instances {
    if {[string first "$instance/" $name] == 0} { return 1 }
  }
  return 0
}

# Pins of one port, bit by bit, on the unit's instances. A pattern matches the
# brackets of a name literally only when escaped, while a bus name alone
# matches all of its bits. A net that reaches several instances (rst_n) is
# taken once.
proc port_pins {port instances} {
  set pins [dict create]
  foreach instance $instances {
    foreach pin [get_pins -quiet [escape $instance/$port]] {
      set net [get_nets -quiet -of_objects $pin]
      if {$net ni {"" NULL}} { dict set pins [get_full_name $net] $pin }
    }
  }
  return [dict values $pins]
}

# Loads of an output pin of the unit, outside the unit. We walk the hierarchy
# from the pin's outer net and never enter the unit, because a feed-through in
# the unit (rst_n to the table port's b_ready in kt_fault) would otherwise
# join the output to every load of its input.
proc outside_loads {pin instances} {
  set loads {}
  set visited {}
  set queue [list [get_nets -of_objects $pin]]
  while {[llength $queue]} {
    set queue [lassign $queue net]
    if {$net in {"" NULL} || [get_full_name $net] in $visited} { continue }
    lappend visited [get_full_name $net]
    set iterator [$net pin_iterator]
    while {[$iterator has_next]} {
      set load [$iterator next]
      if {[inside [get_full_name $load] $instances]} { continue }
      if {[get_property $load is_hierarchical]} {
        set term [$load term]
        if {$term ni {"" NULL}} { lappend queue [$term net] }
      } elseif {[get_property $load direction] eq "input"} {
        lappend loads $load
      }
    }
    $iterator finish
    set iterator [$net term_iterator]
    while {[$iterator has_next]} {
      set outer [[$iterator next] pin]
      if {[string first "/" [get_full_name $outer]] < 0} {
        if {[get_property $outer direction] eq "output"} { lappend loads $outer }
      } elseif {![inside [get_full_name $outer] $instances]} {
        set parent [get_nets -quiet -of_objects $outer]
        if {$parent ni {"" NULL}} { lappend queue $parent }
      }
    }
    $iterator finish
  }
  return $loads
}

# Arrival and required times of every port bit
set rows {}
set missing {}
foreach {unit instances} $units {
  foreach instance $instances {
    if {[get_cells -quiet [escape $instance]] eq ""} {
      error "BUDGET $instance of $unit is not a module of its own in $::env(NETLIST)"
    }
  }
  set channel [open $::env(PORT_DIR)/$unit.ports r]
  set port_list [read $channel]
  close $channel
  foreach {direction port} $port_list {
    if {$port in $skipped_ports} { continue }
    set pins [port_pins $port $instances]
    if {![llength $pins]} {
      lappend missing [list $unit $direction $port "no connected pin in the full design"]
      continue
    }
    foreach pin $pins {
      set drivers {}
      set loads {}
      foreach leaf [leaf_pins [get_nets -of_objects $pin]] {
        set name [get_full_name $leaf]
        set is_port [expr {[string first "/" $name] < 0}]
        set leaf_direction [get_property $leaf direction]
        if {$is_port ? $leaf_direction eq "input" : $leaf_direction eq "output"} {
          lappend drivers $leaf
        } elseif {$direction eq "input" && [inside $name $instances]} {
          # An input's room is the unit's own, because a net such as rst_n
          # also reaches every other unit
          lappend loads $leaf
        }
      }
      if {$direction eq "output"} { set loads [outside_loads $pin $instances] }
      if {![llength $drivers]} {
        lappend missing [list $unit $direction $port "constant, no driving cell"]
        continue
      }
      if {[llength $drivers] > 1} {
        lappend missing [list $unit $direction $port "[llength $drivers] drivers"]
        continue
      }
      if {![llength $loads]} {
        lappend missing [list $unit $direction $port \
          [expr {$direction eq "input" ? "not read in the unit" : "not read outside the unit"}]]
        continue
      }
      set driver [lindex $drivers 0]
      set arrival_late [lindex [pin_times report_arrival $driver WC] 3]
      set arrival_early [lindex [pin_times report_arrival $driver BC] 0]
      set setup_required ""
      set hold_required ""
      foreach load $loads {
        set setup [lindex [pin_times report_required $load WC] 2]
        set hold [lindex [pin_times report_required $load BC] 1]
        if {$setup ne "" && ($setup_required eq "" || $setup < $setup_required)} {
          set setup_required $setup
        }
        if {$hold ne "" && ($hold_required eq "" || $hold > $hold_required)} {
          set hold_required $hold
        }
      }
      if {$arrival_late eq ""} {
        lappend missing [list $unit $direction $port \
          "no arrival at its driver, which is a tie cell or an untimed start"]
        continue
      }
      if {$setup_required eq ""} {
        lappend missing [list $unit $direction $port "no timed path from the port"]
        continue
      }
      lappend rows [list $unit $direction $port $arrival_late $arrival_early \
        $setup_required $hold_required]
    }
  }
}

# Worst bit of each group
set groups [dict create]
foreach row $rows {
  lassign $row unit direction group late early setup hold
  set key [list $unit $direction $group]
  if {![dict exists $groups $key]} {
    dict set groups $key [list 1 $late $early $setup $hold [expr {$setup - $late}]]
    continue
  }
  lassign [dict get $groups $key] bits group_late group_early group_setup group_hold group_slack
  dict set groups $key [list [incr bits] [expr {max($group_late, $late)}] \
    [expr {min($group_early, $early)}] [expr {min($group_setup, $setup)}] \
    [expr {max($group_hold, $hold)}] [expr {min($group_slack, $setup - $late)}]]
}

# Budgets. An input is delayed by the latest arrival plus the wire margin and at
# least by the earliest arrival. An output is delayed by the receiving unit's
# path to its first flop, and at least by its hold requirement.
puts [format "BUDGET %-11s %-6s %-28s %4s %8s %8s %8s %8s %8s %8s  %s" unit dir group bits \
  arrival early required hold max_delay min_delay fit]
set over 0
set budget_lines {}
foreach key [lsort [dict keys $groups]] {
  lassign $key unit direction group
  lassign [dict get $groups $key] bits late early setup hold slack
  if {$direction eq "input"} {
    set max_delay [expr {$late + $wire_margin}]
    set min_delay $early
  } else {
    set max_delay [expr {$period - $setup}]
    set min_delay [expr {-$hold}]
  }
  # Both sides of the boundary fit when the group's latest arrival plus the
  # margin is no later than its earliest required time
  set room [expr {$setup - $late - $wire_margin}]
  if {$room < 0} { incr over }
  puts [format "BUDGET %-11s %-6s %-28s %4d %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f  %s" $unit \
    $direction $group $bits $late $early $setup $hold $max_delay $min_delay \
    [expr {$room < 0 ? "over by [format %.1f [expr {-$room}]] ps (worst bit slack [format %.1f $slack])" : "fits"}]]
  lappend budget_lines [format "  {%s %s %s %.0f %.0f}" $unit $direction $group $max_delay $min_delay]
}
# A group none of whose bits has a timed path, because its nets are unread,
# constant or not found in the full design, keeps the flat share of a client
# port
set flat {}
foreach entry $missing {
  lassign $entry unit direction group reason
  if {[dict exists $groups [list $unit $direction $group]]} { continue }
  if {[dict exists $flat [list $unit $group]]} { continue }
  dict set flat [list $unit $group] $reason
  puts "BUDGET $unit $direction $group keeps the flat share: $reason"
  lappend budget_lines "  {$unit flat $group}"
}
puts "BUDGET [dict size $groups] groups from the full design, $over over their room,\
  [dict size $flat] groups at the flat share"

# Generated part of the SDC, between its markers
set sdc_file $::env(SDC)
set channel [open $sdc_file r]
set text [read $channel]
close $channel
set begin "# Generated port budgets, begin"
set end "# Generated port budgets, end"
set first [string first $begin $text]
set last [string first $end $text]
if {$first < 0 || $last < $first} { error "BUDGET no generated section in $sdc_file" }
set section [join [list $begin \
  "# Written by syn/budgets.tcl through make budgets, from the make synth netlist of kt_top." \
  "# Unit, direction, port group, maximum and minimum delay in ps." \
  "set unit_budgets \{" {*}$budget_lines "\}" ""] "\n"]
set text "[string range $text 0 [expr {$first - 1}]]$section[string range $text $last end]"
set channel [open $sdc_file w]
puts -nonewline $channel $text
close $channel
puts "BUDGET wrote [llength $budget_lines] groups into $sdc_file"

# Budgets that overlap across a boundary give a unit less than it uses
if {$over} {
  puts "BUDGET failed: $over groups do not fit their room"
  exit 1
}
