source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set summary [open pnr_summary.txt w]

# PARASITICS
# Timing is read only from the extracted SPEF of the routed design, because an
# estimate could pass a layout that the extracted wires fail.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts $summary "error no 6_final.spef"
  close $summary
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master isCore] && ![$master isFiller] && [$master getType] != "CORE_WELLTAP" } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
    if { [$master isSequential] } {
      incr flops
    }
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $summary "cells $cells"
puts $summary "flops $flops"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" [expr { $cell_area + $macro_area }]]
puts $summary [format "utilization_pct %.1f" [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]

# ROUTING
# A signal net with two or more pins and no wire is open.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# FINAL DRC MARKERS
# Counted per type and layer, so that the check can report their cause.
drt::check_drc -output_file drc_final.rpt
set drc 0
set markers [dict create]
set type ""
set report [open drc_final.rpt r]
while { [gets $report line] >= 0 } {
  set line [string trim $line]
  if { [regexp {^violation type:\s*(.*)$} $line -> type] } {
    incr drc
    set type [string map {" " _} [string trim $type]]
  } elseif { [regexp {on Layer (\S+)} $line -> layer] } {
    dict incr markers "$layer $type"
  }
}
close $report
puts $summary "drc_violations $drc"
dict for {key count} $markers {
  puts $summary "drc_marker $key $count"
}

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts $summary [format "setup_ps %s %.1f" $corner $setup]
  puts $summary [format "hold_ps %s %.1f" $corner $hold]
}
puts $summary "end"
close $summary

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  -fields {fanout slew cap} > timing_setup.rpt
report_checks -path_delay min -group_path_count 5 -format full_clock_expanded \
  -fields {fanout slew cap} > timing_hold.rpt
