# Unit-level timing at 425 MHz, for a unit synthesized alone
set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk]

# A unit's neighbours are absent, so every port but the clock gets the same
# budget as a client port of the full design. Port-to-port paths are therefore
# only indicative, and the flop-to-flop paths are the ones a unit run checks.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $outputs
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk $outputs

# The node_id strap and the reset are cut as in the full design
set strap [get_ports -quiet node_id]
if {[llength $strap]} {
  set_false_path -from $strap
}
if {![info exists ::env(KT_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
