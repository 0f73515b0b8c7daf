# CLOCK TREE REPAIR
# Port delays are counted from the clock port, so every input path loses the
# tree insertion delay (about 300 ps at WC) to hold. With BUFx2 the stock repair
# needs about ten cells on each input bit and stops at its limit of 20% of the
# instances. The platform's hold buffers (HB*xp67, left out by its don't-use
# list) carry up to three times the delay of a BUFx2, so they are allowed for
# this repair only, and the limit is lifted.
repair_timing -setup -repair_tns 100 -verbose

set hold_buffers [get_lib_cells HB*xp67_ASAP7_75t_R]
unset_dont_use $hold_buffers
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
set_dont_use $hold_buffers

detailed_placement
check_placement -verbose
