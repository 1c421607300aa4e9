source $::env(LH_UNIT_SDC)

# The clock pins of the units leave a shell as ports, straight from clk or
# through an lh_clock_gate. Such a port carries a clock into the unit's own
# tree and ends at no flop, so the output delay that unit.sdc gives every
# output is taken off it. The enable of each gate stays timed at its latch.
foreach port [all_outputs] {
  set net [get_nets -quiet [get_full_name $port]]
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if { [llength $drivers] == 1 && [llength [get_property $drivers clocks]] > 0 } {
    unset_output_delay -clock clk $port
  }
}
