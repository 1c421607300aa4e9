# Figures of the routed unit: routing, cells and area from the database,
# setup and hold slack at each corner with the extracted parasitics.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# a signal net with two or more pins must carry routing
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK} } { continue }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } { continue }
  incr nets
  if { [$net getWire] == "NULL" } { incr unrouted }
}

# taps, fillers and decaps are not counted as cells
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
  } elseif { [string match CORE* [$master getType]] && [$master getType] != "CORE" } {
    continue
  } elseif { [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]] } {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [[$block getCoreArea] area]
set core_area [expr {double($core) / $dbu / $dbu}]

set f [open $::env(REPORTS_DIR)/lh_pnr_summary.txt w]
puts $f "nets $nets"
puts $f "unrouted $unrouted"
puts $f "cells $cells"
puts $f "macros $macros"
puts $f "area [format %.1f $area]"
puts $f "core_area [format %.1f $core_area]"
# slacks unrounded, so that a slack just below zero reads as negative
foreach corner $::env(CORNERS) {
  puts $f "setup $corner [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]"
  puts $f "hold $corner [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]"
}
puts $f "violations setup [sta::endpoint_violation_count max]"
puts $f "violations hold [sta::endpoint_violation_count min]"

# an unclocked flop, an endpoint or port without constraint, or a loop
# leaves paths that no slack above covers
puts $f "constraints [expr {[check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay -loops] ? "complete" : "incomplete"}]"
close $f

# the worst path of each check at each corner, for a failing unit
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {fanout input_pin} -digits 1 \
    > $::env(REPORTS_DIR)/lh_pnr_setup_$corner.txt
  report_checks -path_delay min -corner $corner -fields {fanout input_pin} -digits 1 \
    > $::env(REPORTS_DIR)/lh_pnr_hold_$corner.txt
}
exit
