# Figures of the routed unit for check_reports.py

set report_file $::env(REPORTS_DIR)/5_route_signoff.rpt
set channel [open $report_file w]

# Routed nets
# A signal net with two or more pins and no wire is open.
set block [ord::get_db_block]
set nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
    puts $channel "open_net [$net getName]"
  }
}
puts $channel "nets_routed [expr {$nets - $open_nets}]"
puts $channel "nets_open $open_nets"

# Cells and area, tap cells and macros included
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $channel "cells $cells"
puts $channel "area_um2 [format %.1f $area]"
close $channel

# Timing on extracted wires
# The timer sees the extracted wires only once they are read back from SPEF,
# as in the flow's final report. Setup and hold are both reported at every
# corner, because a macro has the same timing at both while the clock tree
# does not. The lists of endpoints below zero give the TNS.
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

foreach corner $::env(CORNERS) {
  set name [string tolower $corner]
  foreach {check delay} {setup max hold min} {
    set prefix $::env(REPORTS_DIR)/5_route_${check}_$name
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -fields {slew cap fanout} > $prefix.rpt
    report_checks -corner $corner -path_delay $delay -format end -slack_max 0 \
      -group_path_count 1000000 > ${prefix}_ends.rpt
  }
}

# Clock tree latency
# The port delays count from one flop of the tree, so the spread of the
# latency over the register clock pins shows how far that choice can be off.
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner > $::env(REPORTS_DIR)/5_route_latency_[string tolower $corner].rpt
}
