# One unit alone at 320 MHz. ASAP7 units: ps, fF.
# The unit's neighbours are unknown here, so every port between units gets a
# fixed share of the cycle: the driving unit's flop and wires take 30% before
# an input arrives, and the receiving unit's logic and wires take 30% after an
# output leaves. A unit that meets this leaves 40% of the cycle to its own
# paths from port to port. Ports wired straight to a port of lh_top get the
# budgets of the block instead.

set clk_period 3125.0
# lh_sched's queue_clk is clk through a clock gate in lh_subch, so both
# ports carry the one clock and every flop of the unit is timed
create_clock -name clk -period $clk_period [get_ports -quiet {clk queue_clk}]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set in_share  0.30
set out_share 0.30

# block budgets, the values of lehira.sdc
set host_in_max  1250
set host_in_min  60
set host_out_max 1250
set host_out_min -20
set phy_in_max   940
set phy_in_min   60
set phy_out_max  1560
set phy_out_min  -20
set misc_in_max  1250
set misc_in_min  60

# block-boundary ports by name
# The AXI, APB and PHY ports keep their block names in every unit. The list
# below holds the other unit ports that lh_top wires straight to its own
# ports, because a name such as cmd0 is a port between units elsewhere.
set design ""
if { [info exists ::env(DESIGN_NAME)] } {
  set design $::env(DESIGN_NAME)
}
array set boundary {
  lh_csr        {irq host}
  lh_sched      {cmd0 phy cmd1 phy}
  lh_subch      {cg_test_en misc}
  lh_clock_gate {test_en misc}
  lh_sync       {async_in misc}
  lh_top        {rst_n misc cg_test_en misc temp_rate misc irq host}
}

proc lh_port_budget { design name } {
  global boundary
  regsub {\[[0-9]+\]$} $name {} base
  if { [string match s_axi* $base] || [string match s_apb_* $base] } {
    return host
  }
  if { [string match m_phy* $base] } {
    return phy
  }
  if { [info exists boundary($design)] } {
    foreach {port budget} $boundary($design) {
      if { $port == $base } {
        return $budget
      }
    }
  }
  return unit
}

set unit_inputs {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  set budget [lh_port_budget $design [get_full_name $port]]
  if { $budget == "unit" } {
    lappend unit_inputs $port
  } else {
    set_input_delay -clock clk -max [set ${budget}_in_max] $port
    set_input_delay -clock clk -min [set ${budget}_in_min] $port
  }
}
foreach port [all_outputs] {
  set budget [lh_port_budget $design [get_full_name $port]]
  if { $budget == "unit" } {
    lappend unit_outputs $port
  } else {
    set_output_delay -clock clk -max [set ${budget}_out_max] $port
    set_output_delay -clock clk -min [set ${budget}_out_min] $port
  }
}

# Delays of ports between units are taken from the clock at one of the unit's
# own flops, not at the clk port. The flops of the neighbouring unit hang on
# the same balanced tree, and after clock tree synthesis the clock reaches
# them 160 to 300 ps after the port, so a delay from the port misses hold by
# that much at every input that goes straight into a flop. The reference pin
# follows the tree at each corner and is at zero while the clock is still
# ideal.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

if { [llength $unit_inputs] > 0 } {
  set_input_delay -clock clk -reference_pin $reference -max [expr {$in_share * $clk_period}] $unit_inputs
  set_input_delay -clock clk -reference_pin $reference -min 60 $unit_inputs
}

# Every cfg_ port of every unit is wired straight from an lh_csr, lh_csr_rh,
# lh_csr_pm or lh_csr_ras flop, so it arrives at the clock-to-output delay of
# a flop instead of the 30% share. 150 ps is the slow-corner delay of
# DFFHQNx1 into 11.5 fF. The ports stay timed.
set cfg_inputs [get_ports -quiet cfg_*]
if { [llength $cfg_inputs] > 0 } {
  set_input_delay -clock clk -reference_pin $reference -max 150 $cfg_inputs
}

if { [llength $unit_outputs] > 0 } {
  set_output_delay -clock clk -reference_pin $reference -max [expr {$out_share * $clk_period}] $unit_outputs
  set_output_delay -clock clk -reference_pin $reference -min -20 $unit_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
