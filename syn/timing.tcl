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

# Depth counts the cell outputs after the startpoint.
proc path_depth { path } {
  set depth 0
  set first 1
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { !$first && [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr depth
    }
    set first 0
  }
  return $depth
}

# SUMMARY
set summary [open $report_dir/timing_summary.txt w]
puts $summary "corner WC"
puts $summary "clock_period_ps 2500"
puts $summary "wns_ps [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $summary

# WORST PATHS, ONE PER ENDPOINT
set table [open $report_dir/timing_paths.txt w]
puts $table "slack_ps\tdepth\tstartpoint\tendpoint"
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack] {
  puts $table [format "%s\t%d\t%s\t%s" [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $table

# WORST SLACK PER UNIT AND SUBMODULE
# Every endpoint is visited, because the unit of a flattened or kept module is
# the first part of its instance name.
proc unit_of { name } {
  set first [lindex [split $name "/."] 0]
  if { ![string match "*/*" $name] } {
    return "ports"
  } elseif { [string match "u_*" $first] } {
    return $first
  }
  return "top"
}

# Submodule of a unit: the kept module below it, or the unit's own logic. A
# unit that synthesis flattened leaves its kept modules named unit.instance.
proc submodule_of { name } {
  set unit [unit_of $name]
  set parts [split $name "/"]
  set first [lindex $parts 0]
  if { ![string match "u_*" $unit] } {
    return $unit
  } elseif { $first != $unit && [llength $parts] >= 3 } {
    return "$unit/[string range $first [string length $unit.] end]"
  } elseif { $first == $unit && [llength $parts] >= 4 } {
    return "$unit/[lindex $parts 1]"
  }
  return "$unit/top"
}

foreach group {units submodules} {
  set worst($group) [dict create]
  set count($group) [dict create]
  set failing($group) [dict create]
}
foreach pin [sta::endpoints] {
  set slack [sta::endpoint_slack $pin core_clock max]
  if { $slack == "INF" || $slack > 1e20 } {
    continue
  }
  set name [get_full_name $pin]
  foreach group {units submodules} key [list [unit_of $name] [submodule_of $name]] {
    dict incr count($group) $key
    if { $slack < 0 } {
      dict incr failing($group) $key
    }
    if { ![dict exists $worst($group) $key] || $slack < [lindex [dict get $worst($group) $key] 0] } {
      dict set worst($group) $key [list $slack $pin]
    }
  }
}

foreach group {units submodules} {
  set table [open $report_dir/timing_$group.txt w]
  puts $table "unit\tendpoints\tfailing\tworst_ps\tdepth\tstartpoint\tendpoint"
  dict for {key entry} $worst($group) {
    lassign $entry slack pin
    set path [lindex [find_timing_paths -path_delay max -to $pin] 0]
    set fails 0
    if { [dict exists $failing($group) $key] } {
      set fails [dict get $failing($group) $key]
    }
    puts $table [format "%s\t%d\t%d\t%.1f\t%d\t%s\t%s" $key [dict get $count($group) $key] $fails \
      [get_property $path slack] [path_depth $path] [get_full_name [get_property $path startpoint]] \
      [get_full_name $pin]]
  }
  close $table
}

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/timing_worst.txt
report_wns
report_tns
