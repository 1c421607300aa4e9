# Lehira-DMC constraints: one clock, 320 MHz. ASAP7 units: ps, fF.
# Every port other than clk has a maximum and a minimum input or output
# delay. Budgets are the share of the cycle spent outside the block.

set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]
# jitter and pre-layout skew allowance
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# AXI and APB: the master's flop and the interconnect take 40% of the cycle,
# and the fastest external path is a flop's clock-to-output at the fast corner
set host_in_max  1250
set host_in_min  60
# the receiving flop and wire take 40%, and it needs 20 ps of hold
set host_out_max 1250
set host_out_min -20

# PHY: the PHY's registered outputs arrive at 30% of the cycle, and the
# PHY samples its inputs with 50% of the cycle taken by its input stage
# and the wires to the die edge
set phy_in_max   940
set phy_in_min   60
set phy_out_max  1560
set phy_out_min  -20

# misc inputs: the reset and the static test enable come from flops of the
# system, temp_rate is asynchronous (see the exception below)
set misc_in_max  1250
set misc_in_min  60


proc lh_set_in { ports max min } {
  set_input_delay -clock clk -max $max $ports
  set_input_delay -clock clk -min $min $ports
}
proc lh_set_out { ports max min } {
  set_output_delay -clock clk -max $max $ports
  set_output_delay -clock clk -min $min $ports
}

foreach p [all_inputs] {
  set n [get_full_name $p]
  if { $n == "clk" } { continue }
  if { [string match s_axi* $n] || [string match s_apb_* $n] } {
    lh_set_in $p $host_in_max $host_in_min
  } elseif { [string match m_phy* $n] } {
    lh_set_in $p $phy_in_max $phy_in_min
  } else {
    lh_set_in $p $misc_in_max $misc_in_min
  }
}
foreach p [all_outputs] {
  set n [get_full_name $p]
  if { [string match m_phy* $n] } {
    lh_set_out $p $phy_out_max $phy_out_min
  } else {
    lh_set_out $p $host_out_max $host_out_min
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Exception: temp_rate is asynchronous to clk and enters only the two-flop
# synchronizer u_rate_sync (lh_sync), so no path from it is timed. Each bit has
# its own synchronizer, and no skew between the bits is bounded here because
# lh_ref uses the fastest rate of the last four synchronized samples, which
# absorbs the two cycles allowed at the port and the cycle the synchronizers add.
set_false_path -from [get_ports {temp_rate[*]}]
