# One unit alone at 320 MHz. ASAP7 units: ps, fF.
# The unit's neighbours are unknown here, so every port other than clk gets a
# fixed share of the cycle: the driving unit's flop and wires take 30% before
# an input arrives, and the receiving unit's logic and wires take 30% after an
# output leaves. A unit that meets this leaves 40% of the cycle to its own
# paths from port to port.

set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set in_share  0.30
set out_share 0.30

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Port delays are taken from the clock at one of the unit's own flops, not at
# the clk port. The flops of the neighbouring unit hang on the same balanced
# tree, and after clock tree synthesis the clock reaches them 160 to 300 ps
# after the port, so a delay from the port misses hold by that much at every
# input that goes straight into a flop. The reference pin follows the tree at
# each corner and is at zero while the clock is still ideal.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay -clock clk -reference_pin $reference -max [expr {$in_share * $clk_period}] $inputs
set_input_delay -clock clk -reference_pin $reference -min 60 $inputs

# Every cfg_ port of every unit is wired straight from an lh_csr, lh_csr_rh,
# lh_csr_pm or lh_csr_ras flop, so it arrives at the clock-to-output delay of
# a flop instead of the 30% share. 150 ps is the slow-corner delay of
# DFFHQNx1 into 11.5 fF. The ports stay timed.
set cfg_inputs [get_ports -quiet cfg_*]
if {[llength $cfg_inputs] > 0} {
  set_input_delay -clock clk -reference_pin $reference -max 150 $cfg_inputs
}

set_output_delay -clock clk -reference_pin $reference -max [expr {$out_share * $clk_period}] $outputs
set_output_delay -clock clk -reference_pin $reference -min -20 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
