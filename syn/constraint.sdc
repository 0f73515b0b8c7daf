# BUDGETS (ps)
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# CLOCK
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
# Port delays are counted from the clock at a flop of this block, which stands
# for the neighbouring block's flop on the same clock tree. Counted from the
# clock port instead, every input would lose the whole tree insertion delay
# (about 300 ps at WC) to hold and every output would gain it on setup.
set reference_clock_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference_clock_pin $pin
    break
  }
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock -reference_pin $reference_clock_pin $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $reference_clock_pin $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $reference_clock_pin [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $reference_clock_pin [all_outputs]
