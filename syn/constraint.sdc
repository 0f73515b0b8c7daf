# BUDGETS (ps)
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# CLOCK
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
