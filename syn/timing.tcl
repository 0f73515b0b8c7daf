# SLOW CORNER
foreach lib $::env(GTM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GTM_NETLIST)
link_design $::env(GTM_TOP)
read_sdc $::env(GTM_SDC)

# Before placement the reset is one unbuffered net to every flop, so its paths
# say nothing yet and are left out. Only data pins are timed here.
set reset_ports [get_ports -quiet i_rst_n]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

set report_dir $::env(GTM_REPORT_DIR)

# SUMMARY
set summary [open $report_dir/timing_summary.txt w]
puts $summary "corner WC"
puts $summary "clock_period_ps 2500"
puts $summary "wns_ps [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $summary

# WORST PATHS, ONE PER ENDPOINT
# Depth counts the cell outputs after the startpoint.
set table [open $report_dir/timing_paths.txt w]
puts $table "slack_ps\tdepth\tstartpoint\tendpoint"
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack] {
  set depth 0
  set first 1
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { !$first && [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr depth
    }
    set first 0
  }
  puts $table [format "%s\t%d\t%s\t%s" [get_property $path slack] $depth \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $table

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/timing_worst.txt
report_wns
report_tns
