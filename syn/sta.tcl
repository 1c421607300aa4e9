# Timing of the synthesized netlist at the slow corner (WC) only, before
# placement: no wire parasitics, ideal clock.
source $::env(PLATFORM_TCL)
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# Report-only exception, not in the SDC: before placement each registered
# reset of lh_top (a *rst_n_reg flop) is one unbuffered net to every
# resettable flop of its unit, so its paths are meaningless until the flow
# buffers them. make pnr times them from the unit's rst_n pin. The paths from
# the rst_n port into those flops are timed here.
# A single unit has no such register, because its rst_n is a port that
# syn/unit.sdc budgets like any other input.
if { $::env(DESIGN_NAME) eq "lh_top" } {
  set reset_registers [get_cells -hierarchical -quiet *rst_n_reg*]
  if { [llength $reset_registers] == 0 } {
    error "no registered reset found in the netlist"
  }
  set_false_path -from $reset_registers
}

set dir $::env(REPORTS_DIR)
set f [open $dir/lh_sta_summary.txt w]
puts $f "corner WC"
puts $f "abc_script [expr {$::env(ABC_AREA) ? "area" : "speed"}]"
puts $f "clock_period [format %.1f [get_property [get_clocks clk] period]]"
# worst slack is positive when met
puts $f "wns [format %.1f [worst_slack -max]]"
puts $f "tns [format %.1f [total_negative_slack -max]]"
puts $f "setup_violations [sta::endpoint_violation_count max]"
close $f

# one line per failing endpoint, worst first
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -slack_max 0 -sort_by_slack -format summary \
  > $dir/lh_sta_failing.txt
# the worst paths in full, one per endpoint
report_checks -path_delay max -group_path_count 300 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -fields {fanout input_pin} -digits 1 \
  > $dir/lh_sta_worst.txt
exit
