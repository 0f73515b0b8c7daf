# BUDGETS (ps)
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# CLOCK
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The spill hand-over block, laid out alone, takes the gated core clock of its
# parent on a port of its own. That port gets a clock in phase with the core
# clock, so the paths between the two are timed like paths within one clock.
if { [llength [get_ports -quiet i_gclk]] } {
  create_clock -name gated_clock -period $clock_period [get_ports i_gclk]
}

# PORT DELAY REFERENCE
# The neighbour that drives or samples a port sits on the same clock tree, so
# port delays are counted from the clock as it arrives at a flop of this unit
# rather than at the clock port. Otherwise every input path loses the tree
# insertion delay to hold and every output path adds it to setup. The reference
# is the first flop by name that is clocked straight from the clock port, so
# that no clock gate delay is added.
proc direct_clock_pin {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set net [get_nets -of_objects $pin]
    if { [lindex [split [get_full_name $net] "/"] end] == "i_clk" } {
      lappend names [get_full_name $pin]
    }
  }
  if { [llength $names] == 0 } {
    error "no flop is clocked from i_clk"
  }
  return [get_pins [lindex [lsort $names] 0]]
}
set reference_pin [direct_clock_pin]

# PORT DELAYS
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $reference_pin [all_outputs]
